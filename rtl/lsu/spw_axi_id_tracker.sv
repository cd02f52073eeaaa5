// AXI ID tracker

module spw_axi_id_tracker
  import spw_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter bit IsWrite = 1'b0,
    localparam int unsigned NumIds = IsWrite ? Cfg.write_slots : Cfg.read_slots,
    localparam int unsigned IdW = Cfg.axi_id_width,
    localparam int unsigned CountW = $clog2(NumIds + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic req_i,
    input logic [IdW-1:0] req_id_i,
    input logic resp_i,
    input logic [IdW-1:0] resp_id_i,

    output logic [NumIds-1:0] busy_o,
    output logic free_valid_o,
    output logic [IdW-1:0] free_id_o,
    output logic [CountW-1:0] count_o,
    output logic error_o
);

  logic [NumIds-1:0] busy_q;
  logic [NumIds-1:0] set_mask;
  logic [NumIds-1:0] clear_mask;
  logic [CountW-1:0] count_q;

  assign set_mask = req_i ? (NumIds'(1) << req_id_i) : '0;
  assign clear_mask = resp_i ? (NumIds'(1) << resp_id_i) : '0;

  // Flag a request on a busy ID or a response on an idle one
  assign error_o = (req_i && ((busy_q & set_mask) != '0 || (32'(req_id_i) >= NumIds)))
      || (resp_i && ((busy_q & clear_mask) == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      count_q <= '0;
    end else begin
      busy_q  <= (busy_q | set_mask) & ~clear_mask;
      count_q <= count_q + CountW'(req_i) - CountW'(resp_i);
    end
  end

  // Lowest free ID
  always_comb begin
    free_valid_o = 1'b0;
    free_id_o = '0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!busy_q[id]) begin
        free_valid_o = 1'b1;
        free_id_o = IdW'(id);
      end
    end
  end

  assign busy_o  = busy_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  no_request_on_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i |-> (busy_q & set_mask) == '0 && 32'(req_id_i) < NumIds);
  no_response_on_idle_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i |-> (busy_q & clear_mask) != '0);
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= NumIds);
  count_matches_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == 32'($countones(busy_q)));
`endif

endmodule

// AXI ID tracker checks

module spw_axi_id_tracker_sva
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
    input logic [NumIds-1:0] busy_o,
    input logic free_valid_o,
    input logic [IdW-1:0] free_id_o,
    input logic [CountW-1:0] count_o,
    input logic error_o
);

  // Count outstanding requests per ID
  logic [NumIds-1:0][CountW-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        outstanding_q[id] <= outstanding_q[id]
            + CountW'(req_i && 32'(req_id_i) == id)
            - CountW'(resp_i && 32'(resp_id_i) == id);
      end
    end
  end

  // Look up the responding ID
  logic response_outstanding;

  always_comb begin
    response_outstanding = 1'b0;
    for (int id = 0; id < NumIds; id++) begin
      if (32'(resp_id_i) == id && outstanding_q[id] != '0) begin
        response_outstanding = 1'b1;
      end
    end
  end

  // Check the proof's assumptions
  request_takes_free_id :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    req_i |-> free_valid_o && req_id_i == free_id_o);
  response_to_outstanding_id :
  assume property (@(posedge clk_i) disable iff (!rst_ni) resp_i |-> response_outstanding);

  // Check each ID
  for (genvar id = 0; id < NumIds; id++) begin : g_id_check
    id_outstanding_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q[id] <= CountW'(1));
    busy_matches_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o[id] == (outstanding_q[id] == CountW'(1)));
  end

  // Check the outputs against the count
  tracker_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !error_o);
  free_valid_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o == (32'(count_o) < NumIds));
  free_id_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o |-> 32'(free_id_o) < NumIds && (busy_o & (NumIds'(1) << free_id_o)) == '0);

endmodule

bind spw_axi_id_tracker spw_axi_id_tracker_sva #(
    .Cfg(Cfg),
    .IsWrite(IsWrite)
) u_axi_id_tracker_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(req_i),
    .req_id_i(req_id_i),
    .resp_i(resp_i),
    .resp_id_i(resp_id_i),
    .busy_o(busy_o),
    .free_valid_o(free_valid_o),
    .free_id_o(free_id_o),
    .count_o(count_o),
    .error_o(error_o)
);

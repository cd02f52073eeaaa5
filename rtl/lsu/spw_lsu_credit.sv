// Raw lane port credits

module spw_lsu_credit
  import spw_pkg::*;
#(
    parameter  int unsigned Credits = 8,
    localparam int unsigned CountW  = $clog2(Credits + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic spend_i,
    input logic [NUM_LANES-1:0] done_i,
    output logic available_o,
    output logic idle_o
);

  logic [CountW-1:0] credits_q;
  logic [NUM_LANES-1:0][CountW-1:0] done_q;
  logic [NUM_LANES-1:0] done_pending;
  logic give_back;

  // Return one credit once every lane has reported the oldest access
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign done_pending[lane] = (done_q[lane] != '0) || done_i[lane];
  end
  assign give_back = &done_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CountW'(Credits);
      done_q <= '0;
    end else begin
      credits_q <= credits_q - CountW'(spend_i) + CountW'(give_back);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        done_q[lane] <= done_q[lane] + CountW'(done_i[lane]) - CountW'(give_back);
      end
    end
  end

  assign available_o = (credits_q != '0);
  assign idle_o = (credits_q == CountW'(Credits));

`ifndef SYNTHESIS
  no_spend_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> available_o);
  credits_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q) <= Credits);
  no_done_without_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    give_back |-> credits_q != CountW'(Credits));
`endif

endmodule

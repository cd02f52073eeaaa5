// Round-robin arbiter

module spw_lane_arbiter #(
    parameter int unsigned NumReq = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumReq-1:0] req_i,
    output logic [NumReq-1:0] grant_o
);

  logic [NumReq-1:0] last_q;
  logic [NumReq-1:0] after_last;
  logic [NumReq-1:0] preferred;

  // Requesters above the last winner go first
  assign after_last = ~((last_q - 1'b1) | last_q);
  assign preferred = req_i & after_last;
  assign grant_o = (|preferred) ? (preferred & (~preferred + 1'b1)) : (req_i & (~req_i + 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (|req_i) begin
      last_q <= grant_o;
    end
  end

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      grant_o
  ) && ((grant_o & ~req_i) == '0) && ((req_i != '0) == (grant_o != '0)));
`endif

endmodule

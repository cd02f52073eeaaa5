// Lane report counter

module spw_seq_report_count #(
    parameter int unsigned Lanes  = 4,
    parameter int unsigned CountW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Lanes-1:0] pulse_i,
    output logic retire_o,
    output logic [Lanes-1:0][CountW-1:0] pending_o
);

  logic [Lanes-1:0][CountW-1:0] pending_q;
  logic [Lanes-1:0] reported;

  // Retire once every lane has reported the event
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      reported[l] = (pending_q[l] != '0) || pulse_i[l];
    end
  end

  assign retire_o  = &reported;
  assign pending_o = pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        pending_q[l] <= pending_q[l] + CountW'(pulse_i[l]) - CountW'(retire_o);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar l = 0; l < Lanes; l++) begin : g_check
    no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pulse_i[l] && !retire_o |-> pending_q[l] != {CountW{1'b1}});
  end
`endif

endmodule

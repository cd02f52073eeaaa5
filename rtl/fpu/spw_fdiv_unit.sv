// FP divide and square root unit

module spw_fdiv_unit
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    output logic ready_o,
    input fpu_op_e op_i,
    input fp_fmt_e fmt_i,
    input lane_word_t a_i,
    input lane_word_t b_i,
    input rm_e rm_i,
    output logic valid_o,
    output lane_word_t result_o,
    output fflags_t [3:0] flags_o
);

  // verilator lint_off UNUSEDSIGNAL
  // Placeholder until the recurrence is in, which dispatch never sends work to.
  logic unused;
  assign unused = ^{valid_i, op_i, fmt_i, a_i, b_i, rm_i, clk_i, rst_ni};
  // verilator lint_on UNUSEDSIGNAL

  assign ready_o  = 1'b1;
  assign valid_o  = 1'b0;
  assign result_o = '0;
  assign flags_o  = '0;

endmodule

// FP conversion and estimate unit

module spw_fcvt_unit
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input fpu_op_e op_i,
    input ew_e sew_i,
    input logic wide_dst_i,
    input logic narrow_i,
    input lane_word_t a_i,
    input lane_word_t a_hi_i,
    input rm_e rm_i,
    output logic valid_o,
    output lane_word_t result_o,
    output fflags_t [7:0] flags_o
);

  // verilator lint_off UNUSEDSIGNAL
  // Placeholder until the converters are in, which dispatch never sends work to.
  logic unused;
  assign unused = ^{valid_i, op_i, sew_i, wide_dst_i, narrow_i, a_i, a_hi_i, rm_i, clk_i, rst_ni};
  // verilator lint_on UNUSEDSIGNAL

  assign valid_o  = 1'b0;
  assign result_o = '0;
  assign flags_o  = '0;

endmodule

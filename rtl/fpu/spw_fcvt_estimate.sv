// Reciprocal and square-root reciprocal estimate

module spw_fcvt_estimate
  import spw_fp_pkg::*;
#(
    parameter  int unsigned ExpW  = 8,
    parameter  int unsigned ManW  = 23,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input logic clk_i,
    input logic load_i,
    input logic advance_i,
    input logic [Width-1:0] operand_i,
    input logic rsqrt_i,
    input rm_e rm_i,
    output logic [Width-1:0] result_o,
    output fflags_t flags_o
);

  localparam int unsigned CalcW = 13;
  localparam int unsigned CountW = $clog2(ManW + 1);
  localparam int signed Bias = (1 << (ExpW - 1)) - 1;

  typedef logic signed [CalcW-1:0] calc_t;

  // Stage 1

  logic sign;
  logic [ExpW-1:0] field;
  logic [ManW-1:0] fraction;
  logic zero;
  logic infinite;
  logic nan;
  logic snan;

  assign sign = operand_i[Width-1];
  assign field = operand_i[Width-2-:ExpW];
  assign fraction = operand_i[ManW-1:0];
  assign zero = (field == '0) && (fraction == '0);
  assign infinite = (&field) && (fraction == '0);
  assign nan = (&field) && (fraction != '0);
  assign snan = nan && !fraction[ManW-1];

  logic [CountW-1:0] leading;
  logic unused_zero;

  // Normalize subnormal inputs
  spw_fp_add_lzc #(
      .Width(ManW)
  ) u_lzc (
      .data_i (fraction),
      .count_o(leading),
      .zero_o (unused_zero)
  );

  calc_t norm_exp;
  logic [ManW-1:0] norm_fraction;
  logic [6:0] index;

  always_comb begin
    if (field != '0) begin
      norm_exp = calc_t'(field);
      norm_fraction = fraction;
    end else begin
      norm_exp = -calc_t'(leading);
      norm_fraction = (fraction << leading) << 1;
    end
  end

  logic unused_fraction;

  assign unused_fraction = ^norm_fraction[ManW-8:0];

  // Index by the leading fraction bits, and the exponent LSB for the square root
  assign index = rsqrt_i ? {norm_exp[0], norm_fraction[ManW-1-:6]} : norm_fraction[ManW-1-:7];

  logic s1_sign;
  calc_t s1_norm_exp;
  logic [6:0] s1_index;
  logic s1_zero;
  logic s1_infinite;
  logic s1_nan;
  logic s1_snan;
  logic s1_rsqrt;
  rm_e s1_rm;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      s1_sign <= sign;
      s1_norm_exp <= norm_exp;
      s1_index <= index;
      s1_zero <= zero;
      s1_infinite <= infinite;
      s1_nan <= nan;
      s1_snan <= snan;
      s1_rsqrt <= rsqrt_i;
      s1_rm <= rm_i;
    end
  end

  // Stage 2

  logic [6:0] estimate;

  spw_fcvt_estimate_table u_table (
      .rsqrt_i(s1_rsqrt),
      .index_i(s1_index),
      .value_o(estimate)
  );

  localparam logic [Width-1:0] QNaN = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  logic [Width-1:0] result;
  fflags_t flags;
  calc_t rsqrt_exp;
  logic unused_rsqrt_exp;

  // Halve the exponent for the square root, which always lands in the normal range
  assign rsqrt_exp = (calc_t'(3 * Bias - 1) - s1_norm_exp) >>> 1;
  assign unused_rsqrt_exp = ^rsqrt_exp[CalcW-1:ExpW];

  always_comb begin
    calc_t rec_exp;
    logic [ManW-1:0] out_fraction;
    logic to_infinity;
    rec_exp = calc_t'(2 * Bias - 1) - s1_norm_exp;
    out_fraction = {estimate, {(ManW - 7) {1'b0}}};
    to_infinity = (s1_rm == RM_RNE) || (s1_rm == RM_RMM) || (s1_rm == RM_RUP && !s1_sign) ||
        (s1_rm == RM_RDN && s1_sign);
    flags = '0;

    // Handle the special inputs first
    if (s1_nan) begin
      result   = QNaN;
      flags.nv = s1_snan;
    end else if (s1_zero) begin
      result   = {s1_sign, {ExpW{1'b1}}, {ManW{1'b0}}};
      flags.dz = 1'b1;
    end else if (s1_rsqrt && s1_sign) begin
      result   = QNaN;
      flags.nv = 1'b1;
    end else if (s1_infinite) begin
      result = {s1_sign, {(Width - 1) {1'b0}}};
    end else if (s1_rsqrt) begin
      result = {1'b0, ExpW'(rsqrt_exp), out_fraction};
    end else if (rec_exp > calc_t'(2 * Bias)) begin
      result = to_infinity ? {s1_sign, {ExpW{1'b1}}, {ManW{1'b0}}} :
          {s1_sign, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      flags.of = 1'b1;
      flags.nx = 1'b1;
    end else if (rec_exp <= 0) begin
      result = {s1_sign, {ExpW{1'b0}}, {1'b1, out_fraction[ManW-1:1]} >> (rec_exp == 0 ? 0 : 1)};
    end else begin
      result = {s1_sign, ExpW'(rec_exp), out_fraction};
    end
  end

  logic [Width-1:0] s2_result;
  fflags_t s2_flags;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_result <= result;
      s2_flags  <= flags;
    end
  end

  assign result_o = s2_result;
  assign flags_o  = s2_flags;

endmodule

// Divider operand unpacking

module spw_fdiv_unpack
  import spw_fp_pkg::*;
#(
    parameter fp_fmt_e Fmt = FMT_F64,
    parameter int unsigned SlotW = 64,
    parameter int unsigned Precision = 53,
    parameter int unsigned ExpW = 14
) (
    input fp_fmt_e fmt_i,
    input logic [SlotW-1:0] element_i,
    output logic sign_o,
    output logic signed [ExpW-1:0] exponent_o,
    output logic [Precision-1:0] significand_o,
    output logic zero_o,
    output logic inf_o,
    output logic nan_o,
    output logic snan_o
);

  localparam int unsigned CountW = $clog2(Precision + 1);

  logic [63:0] element;
  logic [10:0] exponent_field;
  logic [Precision-2:0] fraction;
  logic exponent_zero;
  logic exponent_ones;
  logic quiet_bit;
  logic signed [ExpW-1:0] bias;
  logic [Precision-1:0] raw_significand;
  logic [CountW-1:0] leading_zeros;

  assign element = 64'(element_i);

  // Split the fields, with the fraction aligned at the top
  always_comb begin
    sign_o = element[15];
    exponent_field = 11'(element[14:10]);
    fraction = (Precision - 1)'(element[9:0]) << (Precision - 1 - F16_MAN_W);
    exponent_ones = &element[14:10];
    quiet_bit = element[9];
    bias = ExpW'(15);
    if (Fmt != FMT_F16 && fmt_i == FMT_F32) begin
      sign_o = element[31];
      exponent_field = 11'(element[30:23]);
      fraction = (Precision - 1)'(element[22:0]) << (Precision - 1 - F32_MAN_W);
      exponent_ones = &element[30:23];
      quiet_bit = element[22];
      bias = ExpW'(127);
    end
    if (Fmt == FMT_F64 && fmt_i == FMT_F64) begin
      sign_o = element[63];
      exponent_field = element[62:52];
      fraction = (Precision - 1)'(element[51:0]);
      exponent_ones = &element[62:52];
      quiet_bit = element[51];
      bias = ExpW'(1023);
    end
  end

  // Classify
  assign exponent_zero = (exponent_field == '0);
  assign zero_o = exponent_zero && (fraction == '0);
  assign inf_o = exponent_ones && (fraction == '0);
  assign nan_o = exponent_ones && (fraction != '0);
  assign snan_o = nan_o && !quiet_bit;

  // Normalize subnormals
  assign raw_significand = {!exponent_zero, fraction};

  spw_fdiv_lzc #(
      .Width(Precision)
  ) u_lzc (
      .bits_i (raw_significand),
      .count_o(leading_zeros)
  );

  assign significand_o = raw_significand << leading_zeros;
  assign exponent_o = ExpW'(signed'({1'b0, exponent_field})) + ExpW'(exponent_zero) - bias -
      ExpW'(leading_zeros);

endmodule

// Conversion operand decode

module spw_fcvt_unpack #(
    parameter  int unsigned ExpW  = 8,
    parameter  int unsigned ManW  = 23,
    parameter  int unsigned SigW  = 32,
    parameter  int unsigned CalcW = 13,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input logic [Width-1:0] operand_i,
    output logic sign_o,
    output logic signed [CalcW-1:0] exponent_o,
    output logic [SigW-1:0] significand_o,
    output logic zero_o,
    output logic inf_o,
    output logic nan_o,
    output logic snan_o
);

  localparam int signed Bias = (1 << (ExpW - 1)) - 1;

  logic [ExpW-1:0] field;
  logic [ManW-1:0] fraction;

  assign field = operand_i[Width-2-:ExpW];
  assign fraction = operand_i[ManW-1:0];
  assign sign_o = operand_i[Width-1];

  // Unbias, giving subnormals the minimum exponent
  assign exponent_o = (field == '0) ? CalcW'(1 - Bias) : $signed(CalcW'(field)) - CalcW'(Bias);

  // Left-align the significand with its hidden bit
  assign significand_o = {field != '0, fraction, {(SigW - ManW - 1) {1'b0}}};

  // Classify
  assign zero_o = (field == '0) && (fraction == '0);
  assign inf_o = (&field) && (fraction == '0);
  assign nan_o = (&field) && (fraction != '0);
  assign snan_o = nan_o && !fraction[ManW-1];

endmodule

// Operand decode with exact widening

module spw_fma_unpack #(
    parameter int unsigned ExpW = 8,
    parameter int unsigned ManW = 23,
    parameter bit Widening = 1'b0,
    parameter int unsigned NarrowExpW = 5,
    parameter int unsigned NarrowManW = 10,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input logic [Width-1:0] operand_i,
    input logic narrow_i,
    output logic sign_o,
    output logic [ExpW-1:0] exponent_o,
    output logic [ManW:0] significand_o,
    output logic zero_o,
    output logic inf_o,
    output logic nan_o,
    output logic snan_o
);

  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;

  logic wide_sign;
  logic [ExpW-1:0] wide_exponent;
  logic [ManW:0] wide_significand;
  logic wide_zero;
  logic wide_inf;
  logic wide_nan;
  logic wide_snan;

  // Decode the own format
  always_comb begin
    logic [ExpW-1:0] field;
    logic [ManW-1:0] fraction;
    field = operand_i[Width-2-:ExpW];
    fraction = operand_i[ManW-1:0];
    wide_sign = operand_i[Width-1];
    wide_exponent = (field == '0) ? ExpW'(1) : field;
    wide_significand = {field != '0, fraction};
    wide_zero = (field == '0) && (fraction == '0);
    wide_inf = (&field) && (fraction == '0);
    wide_nan = (&field) && (fraction != '0);
    wide_snan = wide_nan && !fraction[ManW-1];
  end

  if (Widening) begin : gen_widening
    localparam int unsigned NarrowW = 1 + NarrowExpW + NarrowManW;
    localparam int unsigned NarrowBias = (1 << (NarrowExpW - 1)) - 1;

    logic narrow_sign;
    logic [ExpW-1:0] narrow_exponent;
    logic [ManW:0] narrow_significand;
    logic narrow_zero;
    logic narrow_inf;
    logic narrow_nan;
    logic narrow_snan;

    // Decode the narrow format and rebias, keeping subnormals unnormalized
    always_comb begin
      logic [NarrowExpW-1:0] field;
      logic [NarrowManW-1:0] fraction;
      field = operand_i[NarrowW-2-:NarrowExpW];
      fraction = operand_i[NarrowManW-1:0];
      narrow_sign = operand_i[NarrowW-1];
      narrow_exponent = ExpW'((field == '0) ? 1 : field) + ExpW'(Bias - NarrowBias);
      narrow_significand = {field != '0, fraction, (ManW - NarrowManW)'(0)};
      narrow_zero = (field == '0) && (fraction == '0);
      narrow_inf = (&field) && (fraction == '0);
      narrow_nan = (&field) && (fraction != '0);
      narrow_snan = narrow_nan && !fraction[NarrowManW-1];
    end

    assign sign_o = narrow_i ? narrow_sign : wide_sign;
    assign exponent_o = narrow_i ? narrow_exponent : wide_exponent;
    assign significand_o = narrow_i ? narrow_significand : wide_significand;
    assign zero_o = narrow_i ? narrow_zero : wide_zero;
    assign inf_o = narrow_i ? narrow_inf : wide_inf;
    assign nan_o = narrow_i ? narrow_nan : wide_nan;
    assign snan_o = narrow_i ? narrow_snan : wide_snan;
  end else begin : gen_native
    logic unused_narrow;
    assign unused_narrow = narrow_i;
    assign sign_o = wide_sign;
    assign exponent_o = wide_exponent;
    assign significand_o = wide_significand;
    assign zero_o = wide_zero;
    assign inf_o = wide_inf;
    assign nan_o = wide_nan;
    assign snan_o = wide_snan;
  end

endmodule

// Divider rounding and packing

module spw_fdiv_round
  import spw_fp_pkg::*;
#(
    parameter fp_fmt_e Fmt = FMT_F64,
    parameter int unsigned SlotW = 64,
    parameter int unsigned Precision = 53,
    parameter int unsigned ExpW = 14
) (
    input fp_fmt_e fmt_i,
    input rm_e rm_i,
    input logic sign_i,
    input logic signed [ExpW-1:0] biased_exponent_i,
    input logic [Precision-1:0] significand_i,
    input logic round_i,
    input logic sticky_i,
    input logic tiny_i,
    output logic [SlotW-1:0] result_o,
    output logic overflow_o,
    output logic underflow_o,
    output logic inexact_o
);

  function automatic logic round_up(input rm_e rm, input logic sign, input logic lsb,
                                    input logic half, input logic rest);
    unique case (rm)
      RM_RNE:  return half && (rest || lsb);
      RM_RDN:  return sign && (half || rest);
      RM_RUP:  return !sign && (half || rest);
      RM_RMM:  return half;
      default: return 1'b0;
    endcase
  endfunction

  // Take the format geometry
  int unsigned precision;
  logic signed [ExpW-1:0] exponent_ones;

  always_comb begin
    precision = F16_MAN_W + 1;
    exponent_ones = ExpW'(31);
    if (Fmt != FMT_F16 && fmt_i == FMT_F32) begin
      precision = F32_MAN_W + 1;
      exponent_ones = ExpW'(255);
    end
    if (Fmt == FMT_F64 && fmt_i == FMT_F64) begin
      precision = F64_MAN_W + 1;
      exponent_ones = ExpW'(2047);
    end
  end

  // Round at the format precision
  logic increment;
  logic [Precision:0] rounded;
  logic rounded_carry;
  logic unused_carry;

  assign increment = round_up(rm_i, sign_i, significand_i[0], round_i, sticky_i);

  spw_fdiv_adder #(
      .Width(Precision + 1)
  ) u_increment (
      .a_i({1'b0, significand_i}),
      .b_i('0),
      .carry_i(increment),
      .sum_o(rounded),
      .carry_o(unused_carry)
  );

  assign rounded_carry = rounded[precision];

  // Settle the exponent. A subnormal that rounds up into the hidden bit becomes the smallest
  // normal number.
  logic signed [ExpW-1:0] exponent;
  logic overflow;

  always_comb begin
    if (tiny_i) begin
      exponent = ExpW'(rounded[precision-1]);
    end else begin
      exponent = biased_exponent_i + ExpW'(rounded_carry);
    end
  end

  assign overflow = !tiny_i && (exponent >= exponent_ones);

  assign inexact_o = round_i || sticky_i || overflow;
  assign overflow_o = overflow;

  // Raise UF for any tiny inexact result. Tininess before and after rounding agree here,
  // because a quotient of two p-bit significands is never within 2^-p below a power of two,
  // and a square root is never tiny.
  assign underflow_o = tiny_i && (round_i || sticky_i);

  // Pack, giving infinity or the largest finite number on overflow
  logic to_infinity;

  assign to_infinity = (rm_i == RM_RNE) || (rm_i == RM_RMM) || ((rm_i == RM_RDN) && sign_i) ||
      ((rm_i == RM_RUP) && !sign_i);

  always_comb begin
    logic [10:0] exponent_field;
    logic [51:0] fraction;
    exponent_field = 11'(exponent);
    fraction = 52'(rounded[Precision-2:0]);
    if (overflow) begin
      exponent_field = to_infinity ? 11'(exponent_ones) : 11'(exponent_ones - 1);
      fraction = to_infinity ? '0 : '1;
    end
    result_o = SlotW'({sign_i, exponent_field[4:0], fraction[9:0]});
    if (Fmt != FMT_F16 && fmt_i == FMT_F32) begin
      result_o = SlotW'({sign_i, exponent_field[7:0], fraction[22:0]});
    end
    if (Fmt == FMT_F64 && fmt_i == FMT_F64) begin
      result_o = SlotW'({sign_i, exponent_field, fraction});
    end
  end

endmodule

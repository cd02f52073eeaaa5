// Rounding, overflow and flags

module spw_fma_round
  import spw_fp_pkg::*;
#(
    parameter int unsigned ExpW = 8,
    parameter int unsigned ManW = 23,
    parameter int unsigned ExtW = 11,
    localparam int unsigned Precision = ManW + 1,
    localparam int unsigned Width = 1 + ExpW + ManW
) (
    input rm_e rm_i,
    input logic sign_i,
    input logic signed [ExtW-1:0] exponent_i,
    input logic [Precision-1:0] significand_i,
    input logic round_i,
    input logic guard_i,
    input logic sticky_i,
    output logic [Width-1:0] result_o,
    output logic overflow_o,
    output logic underflow_o,
    output logic inexact_o
);

  localparam int signed MaxExponent = (1 << ExpW) - 2;

  function automatic logic round_up(input rm_e rm, input logic sign, input logic lsb,
                                    input logic half, input logic rest);
    unique case (rm)
      RM_RNE:  return half && (rest || lsb);
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign && (half || rest);
      RM_RUP:  return !sign && (half || rest);
      RM_RMM:  return half;
      default: return 1'b0;
    endcase
  endfunction

  logic increment;
  logic [Precision:0] rounded;
  logic [ExpW-1:0] exponent;
  logic overflow;
  logic exact;
  logic tiny;
  logic unbounded_carry;
  logic overflow_to_inf;

  // Round at the result precision
  assign increment = round_up(rm_i, sign_i, significand_i[0], round_i, guard_i || sticky_i);
  spw_fma_adder #(
      .Width(Precision + 1)
  ) u_increment (
      .a_i({1'b0, significand_i}),
      .b_i('0),
      .carry_i(increment),
      .sum_o(rounded)
  );

  // Take the exponent from the carry or the subnormal encoding
  always_comb begin
    if (rounded[Precision]) begin
      exponent = exponent_i[ExpW-1:0] + ExpW'(1);
    end else if (rounded[Precision-1]) begin
      exponent = exponent_i[ExpW-1:0];
    end else begin
      exponent = '0;
    end
  end

  // Decide overflow from the exponent before rounding, beside the increment
  assign overflow = (exponent_i > ExtW'(MaxExponent)) ||
      ((exponent_i == ExtW'(MaxExponent)) && rounded[Precision]);
  assign exact = !round_i && !guard_i && !sticky_i;

  // Detect tininess after rounding. A subnormal is tiny unless rounding it to full precision with an
  // unbounded exponent would carry up to the smallest normal.
  assign unbounded_carry = (&{significand_i[Precision-2:0], round_i}) && round_up(
      rm_i, sign_i, round_i, guard_i, sticky_i
  );
  assign tiny = !significand_i[Precision-1] && !unbounded_carry;

  always_comb begin
    unique case (rm_i)
      RM_RTZ:  overflow_to_inf = 1'b0;
      RM_RDN:  overflow_to_inf = sign_i;
      RM_RUP:  overflow_to_inf = !sign_i;
      default: overflow_to_inf = 1'b1;
    endcase
  end

  // Pack
  always_comb begin
    if (overflow) begin
      result_o = overflow_to_inf ? {sign_i, {ExpW{1'b1}}, ManW'(0)} :
          {sign_i, ExpW'(MaxExponent), {ManW{1'b1}}};
    end else begin
      result_o = {sign_i, exponent, rounded[ManW-1:0]};
    end
  end

  assign overflow_o  = overflow;
  assign underflow_o = tiny && !exact;
  assign inexact_o   = !exact || overflow;

endmodule

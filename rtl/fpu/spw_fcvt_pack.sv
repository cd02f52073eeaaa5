// Conversion round and pack

module spw_fcvt_pack
  import spw_fp_pkg::*;
#(
    parameter  int unsigned ExpW   = 8,
    parameter  int unsigned ManW   = 23,
    parameter  int unsigned AlignW = 66,
    parameter  int unsigned CalcW  = 13,
    localparam int unsigned Width  = 1 + ExpW + ManW,
    localparam int unsigned Prec   = ManW + 1
) (
    input logic [AlignW-1:0] aligned_i,
    input logic sticky_i,
    input logic signed [CalcW-1:0] biased_i,
    input logic exp_over_i,
    input logic exp_top_i,
    input logic fine_carry_i,
    input logic sign_i,
    input logic zero_i,
    input logic infinite_i,
    input logic nan_i,
    input logic snan_i,
    input logic tiny_i,
    input rm_e rm_i,
    input logic rod_i,
    output logic [Width-1:0] result_o,
    output fflags_t flags_o
);

  typedef logic signed [CalcW-1:0] calc_t;

  function automatic logic round_up(input rm_e rm, input logic rod, input logic sign,
                                    input logic lsb, input logic round, input logic sticky);
    if (rod) return 1'b0;
    unique case (rm)
      RM_RNE:  return round && (sticky || lsb);
      RM_RDN:  return sign && (round || sticky);
      RM_RUP:  return !sign && (round || sticky);
      RM_RMM:  return round;
      default: return 1'b0;
    endcase
  endfunction

  logic [Prec-1:0] kept;
  logic round;
  logic sticky;
  logic inexact;
  logic increment;
  logic [Prec:0] rounded;
  logic carry;
  logic [ManW-1:0] fraction;
  logic [ExpW-1:0] field;
  logic overflow;
  logic to_infinity;

  // Round the aligned significand
  assign kept = aligned_i[AlignW-1-:Prec];
  assign round = aligned_i[AlignW-1-Prec];
  assign sticky = (|aligned_i[AlignW-2-Prec:0]) || sticky_i;
  assign inexact = round || sticky;
  assign increment = round_up(rm_i, rod_i, sign_i, kept[0], round, sticky);
  assign rounded = {1'b0, kept} + (Prec + 1)'(increment);
  assign carry = rounded[Prec];

  // Jam the inexact bit into the LSB for round to odd
  always_comb begin
    fraction = carry ? rounded[ManW:1] : rounded[ManW-1:0];
    fraction[0] = fraction[0] || (rod_i && inexact);
  end

  // Take the exponent, or zero for a subnormal that stays one
  assign field = (rounded[Prec] || rounded[Prec-1]) ? ExpW'(biased_i + calc_t'(carry)) : '0;
  assign overflow = exp_over_i || (exp_top_i && carry);
  assign to_infinity = !rod_i && ((rm_i == RM_RNE) || (rm_i == RM_RMM) ||
                                  (rm_i == RM_RUP && !sign_i) || (rm_i == RM_RDN && sign_i));

  // Pack the special cases and the rounded result
  always_comb begin
    flags_o = '0;
    if (nan_i) begin
      result_o   = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};
      flags_o.nv = snan_i;
    end else if (infinite_i) begin
      result_o = {sign_i, {ExpW{1'b1}}, {ManW{1'b0}}};
    end else if (zero_i) begin
      result_o = {sign_i, {(Width - 1) {1'b0}}};
    end else if (overflow) begin
      result_o = to_infinity ? {sign_i, {ExpW{1'b1}}, {ManW{1'b0}}} :
          {sign_i, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};
      flags_o.of = 1'b1;
      flags_o.nx = 1'b1;
    end else begin
      result_o   = {sign_i, field, fraction};
      flags_o.uf = tiny_i && !fine_carry_i && inexact;
      flags_o.nx = inexact;
    end
  end

endmodule

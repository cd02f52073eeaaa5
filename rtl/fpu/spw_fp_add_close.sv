// FP adder close path

module spw_fp_add_close #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned NarrowManW = 0,
    localparam int unsigned Width = 1 + ExpW + ManW,
    localparam int unsigned SigW = ManW + 1
) (
    input logic clk_i,
    input logic enable_i,
    input logic narrow_i,
    input logic [SigW-1:0] big_sig_i,
    input logic [SigW-1:0] small_sig_i,
    input logic one_apart_i,
    input logic [ExpW-1:0] big_exp_i,
    input logic big_sign_i,
    input spw_fp_pkg::rm_e rm_i,
    output logic [Width-1:0] result_o,
    output logic inexact_o
);

  import spw_fp_pkg::*;

  // The difference keeps one guard bit below the significand
  localparam int unsigned DiffW = SigW + 1;
  localparam int unsigned CountW = $clog2(DiffW + 1);

  // A narrow operand sits at the top of the significand and rounds Offset bits higher
  localparam int unsigned Offset = (NarrowManW == 0) ? 0 : ManW - NarrowManW;

  logic [ExpW-1:0] shift_limit;

  logic [DiffW-1:0] big_q;
  logic [DiffW-1:0] small_q;
  logic [ExpW-1:0] shift_limit_q;
  logic [ExpW-1:0] big_exp_q;
  logic big_sign_q;
  logic one_apart_q;
  logic narrow_q;
  rm_e rm_q;

  // Find the deepest normalization shift, which stops at the minimum exponent
  assign shift_limit = big_exp_i - 1'b1;

  // Align the smaller operand by at most one bit
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      big_q <= {big_sig_i, 1'b0};
      small_q <= one_apart_i ? {1'b0, small_sig_i} : {small_sig_i, 1'b0};
      shift_limit_q <= shift_limit;
      big_exp_q <= big_exp_i;
      big_sign_q <= big_sign_i;
      one_apart_q <= one_apart_i;
      narrow_q <= narrow_i;
      rm_q <= rm_i;
    end
  end

  // Stage 2

  logic guard;
  logic lsb;
  logic [DiffW:0] diff;
  logic [DiffW-1:0] diff_reverse;
  logic [DiffW-1:0] diff_up;
  logic negative;
  logic needs_round;
  logic round_up;
  logic [DiffW-1:0] magnitude;

  // Subtract both ways, and once more with the rounding increment
  assign diff = {1'b0, big_q} - {1'b0, small_q};
  assign diff_reverse = small_q - big_q;
  assign diff_up = big_q - small_q + (narrow_q ? DiffW'(2) << Offset : DiffW'(2));
  assign negative = diff[DiffW];

  // Only a one-apart difference that needs no left shift is inexact. Rounding it up never
  // carries into the next binade, because the difference stays below the larger operand.
  assign guard = narrow_q ? diff[Offset] : diff[0];
  assign lsb = narrow_q ? diff[Offset+1] : diff[1];
  assign needs_round = one_apart_q && diff[DiffW-1] && guard;

  always_comb begin
    unique case (rm_q)
      RM_RNE:  round_up = needs_round && lsb;
      RM_RMM:  round_up = needs_round;
      RM_RUP:  round_up = needs_round && !big_sign_q;
      RM_RDN:  round_up = needs_round && big_sign_q;
      default: round_up = 1'b0;
    endcase

    if (negative) begin
      magnitude = diff_reverse;
    end else if (round_up) begin
      magnitude = diff_up;
    end else begin
      magnitude = diff[DiffW-1:0];
    end
  end

  logic [DiffW-1:0] limit_mask;
  logic [DiffW-1:0] equal_bits;
  logic [DiffW-1:0] big_only;
  logic [DiffW-1:0] small_only;
  logic [DiffW-1:0] indicator;
  logic [CountW-1:0] estimate;
  logic unused_zero;

  // Anticipate the leading one from the operands, in parallel with the subtraction. The
  // estimate is exact or one position short, whichever operand is larger.
  assign equal_bits = ~(big_q ^ small_q);
  assign big_only   = big_q & ~small_q;
  assign small_only = ~big_q & small_q;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DiffW; bit_index++) begin
      logic equal_above;
      logic big_here;
      logic small_here;
      logic big_below;
      logic small_below;
      equal_above = (bit_index == DiffW - 1) ? 1'b1 : equal_bits[bit_index+1];
      big_here = big_only[bit_index];
      small_here = small_only[bit_index];
      big_below = (bit_index == 0) ? 1'b0 : big_only[bit_index-1];
      small_below = (bit_index == 0) ? 1'b0 : small_only[bit_index-1];
      if (equal_above) begin
        indicator[bit_index] = (big_here && !small_below) || (small_here && !big_below);
      end else begin
        indicator[bit_index] = (small_here && !small_below) || (big_here && !big_below);
      end
    end
  end

  // Mark the shift limit in the indicator
  assign limit_mask = (shift_limit_q > ExpW'(SigW)) ? '0 : {1'b1, {SigW{1'b0}}} >> shift_limit_q;

  spw_fp_add_lzc #(
      .Width(DiffW)
  ) u_lzc (
      .data_i (indicator | limit_mask),
      .count_o(estimate),
      .zero_o (unused_zero)
  );

  logic [DiffW-1:0] shifted;
  logic extra_shift;
  logic [SigW-1:0] sig;
  logic unused_guard;
  logic [ExpW-1:0] exp_result;
  logic [ExpW-1:0] exp_field;

  // Normalize by the estimate, then correct a short estimate unless the limit stopped it
  assign shifted = magnitude << estimate;
  assign extra_shift = !shifted[DiffW-1] && (ExpW'(estimate) != shift_limit_q);
  assign {sig, unused_guard} = extra_shift ? {shifted[DiffW-2:0], 1'b0} : shifted;
  assign exp_result = big_exp_q - ExpW'(estimate) - ExpW'(extra_shift);
  assign exp_field = sig[SigW-1] ? exp_result : '0;

  // Exact cancellation gives +0, or -0 when rounding down
  always_comb begin
    if (big_q == small_q) begin
      result_o = {rm_q == RM_RDN, {(Width - 1) {1'b0}}};
    end else begin
      result_o = {big_sign_q ^ negative, exp_field, sig[ManW-1:0]};
    end
  end

  assign inexact_o = needs_round;

`ifndef SYNTHESIS
  // The operand with the larger exponent is normal when they are one apart
  close_big_normal :
  assert property (@(posedge clk_i) enable_i && one_apart_i |-> big_sig_i[SigW-1]);
`endif

endmodule

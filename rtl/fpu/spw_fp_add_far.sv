// FP adder far path

module spw_fp_add_far #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned NarrowExpW = 0,
    parameter int unsigned NarrowManW = 0,
    localparam int unsigned Width = 1 + ExpW + ManW,
    localparam int unsigned SigW = ManW + 1
) (
    input logic clk_i,
    input logic enable_i,
    input logic narrow_i,
    input logic [SigW-1:0] big_sig_i,
    input logic [SigW-1:0] small_sig_i,
    input logic [$clog2(SigW+1)-1:0] small_trailing_zeros_i,
    input logic [ExpW-1:0] exp_diff_i,
    input logic [ExpW-1:0] big_exp_i,
    input logic sign_i,
    input logic eff_sub_i,
    input spw_fp_pkg::rm_e rm_i,
    output logic [Width-1:0] result_o,
    output logic overflow_o,
    output logic inexact_o
);

  import spw_fp_pkg::*;

  // The sum carries the significand, a guard and round bit and a sticky bit
  localparam int unsigned SumW = SigW + 4;
  localparam int unsigned ShiftW = $clog2(SigW + 3);
  localparam logic [ExpW-1:0] ExpMax = '1;

  // A narrow operand sits at the top of the significand and rounds Offset bits higher
  localparam int unsigned Offset = (NarrowManW == 0) ? 0 : ManW - NarrowManW;
  localparam int unsigned LowW = 4 + Offset;
  localparam logic [ExpW-1:0] NarrowExpMax = ExpW'((1 << NarrowExpW) - 1);

  logic [ShiftW-1:0] shift;

  logic [SigW-1:0] big_sig_q;
  logic [SigW-1:0] small_sig_q;
  logic [ShiftW-1:0] shift_q;
  logic [$clog2(SigW+1)-1:0] trailing_zeros_q;
  logic [ExpW-1:0] big_exp_q;
  logic sign_q;
  logic eff_sub_q;
  logic narrow_q;
  rm_e rm_q;

  // Cap the alignment shift, which itself happens in stage 2
  assign shift = (exp_diff_i > ExpW'(SigW + 2)) ? ShiftW'(SigW + 2) : ShiftW'(exp_diff_i);

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      big_sig_q <= big_sig_i;
      small_sig_q <= small_sig_i;
      shift_q <= shift;
      trailing_zeros_q <= small_trailing_zeros_i;
      big_exp_q <= big_exp_i;
      sign_q <= sign_i;
      eff_sub_q <= eff_sub_i;
      narrow_q <= narrow_i;
      rm_q <= rm_i;
    end
  end

  // Stage 2

  logic [SigW+1:0] aligned;
  logic sticky;
  logic [SumW-1:0] small_ext;
  logic [SumW-1:0] small_op;

  // Align the smaller operand and invert it for a subtraction. Bit j of the operand falls
  // below the round bit when j + 2 is less than the shift, so the sticky bit comes from the
  // trailing zero count and no OR tree waits for the shifter.
  assign aligned = {small_sig_q, 2'b00} >> shift_q;
  assign sticky = ((ShiftW + 1)'(trailing_zeros_q) + (ShiftW + 1)'(2)) < (ShiftW + 1)'(shift_q);
  assign small_ext = {1'b0, aligned, sticky};
  assign small_op = eff_sub_q ? ~small_ext : small_ext;

  logic [SumW-1:0] big_ext;
  logic [4:0] round_offset;
  logic [4:0] fine_lsb;
  logic [LowW-1:0] inject_fine;
  logic [LowW-1:0] inject_coarse;
  logic [SumW-1:0] sum_fine;
  logic [SumW-1:0] sum_coarse;
  logic [LowW-1:0] sum_low;
  logic coarse;
  logic [SumW-1:0] sum;
  logic [2:0] lsb_pos;
  logic [LowW-1:0] below_lsb;
  logic [SigW-1:0] sig;
  logic [ExpW:0] exp_result;
  logic [ExpW-1:0] exp_field;
  logic [ExpW-1:0] exp_max;
  logic [Width-1:0] infinity;
  logic [Width-1:0] max_finite;
  logic [Width-1:0] overflow_value;

  // Pick the rounding increment for a result whose LSB sits at bit lsb
  function automatic logic [LowW-1:0] round_inject(input rm_e rm, input logic sign,
                                                   input logic [4:0] lsb);
    logic [LowW-1:0] value;
    unique case (rm)
      RM_RNE, RM_RMM: value = LowW'(1) << (lsb - 1'b1);
      RM_RUP: value = sign ? '0 : (LowW'(1) << lsb) - 1'b1;
      RM_RDN: value = sign ? (LowW'(1) << lsb) - 1'b1 : '0;
      default: value = '0;
    endcase
    return value;
  endfunction

  assign big_ext = {1'b0, big_sig_q, 3'b000};
  assign round_offset = narrow_q ? 5'(Offset) : 5'd0;

  // Round both normalization candidates at once
  assign fine_lsb = (eff_sub_q ? 5'd2 : 5'd3) + round_offset;
  assign inject_fine = round_inject(rm_q, sign_q, fine_lsb);
  assign inject_coarse = round_inject(rm_q, sign_q, fine_lsb + 1'b1);
  assign sum_fine = big_ext + small_op + SumW'(inject_fine) + SumW'(eff_sub_q);
  assign sum_coarse = big_ext + small_op + SumW'(inject_coarse) + SumW'(eff_sub_q);
  assign sum_low = big_ext[LowW-1:0] + small_op[LowW-1:0] + LowW'(eff_sub_q);

  // Take the coarse sum when the finely rounded sum already reached the next binade
  assign coarse = eff_sub_q ? sum_fine[SumW-2] : sum_fine[SumW-1];
  assign sum = coarse ? sum_coarse : sum_fine;
  assign lsb_pos = (eff_sub_q ? 3'd2 : 3'd3) + 3'(coarse);
  assign below_lsb = (LowW'(1) << (5'(lsb_pos) + round_offset)) - 1'b1;

  always_comb begin
    unique case (lsb_pos)
      3'd2: begin
        sig = sum[SigW+1:2];
        exp_result = {1'b0, big_exp_q} - 1'b1;
      end
      3'd4: begin
        sig = sum[SigW+3:4];
        exp_result = {1'b0, big_exp_q} + 1'b1;
      end
      default: begin
        sig = sum[SigW+2:3];
        exp_result = {1'b0, big_exp_q};
      end
    endcase

    // Clear the LSB of an exact tie in round to nearest even
    if (rm_q == RM_RNE && (sum[LowW-1:0] & below_lsb) == '0) begin
      if (narrow_q) begin
        sig[Offset] = 1'b0;
      end else begin
        sig[0] = 1'b0;
      end
    end
  end

  // Encode, with a zero exponent for a subnormal sum
  assign exp_max = narrow_q ? NarrowExpMax : ExpMax;
  assign exp_field = sig[SigW-1] ? exp_result[ExpW-1:0] : '0;
  assign overflow_o = (exp_result >= {1'b0, exp_max});
  assign inexact_o = ((sum_low & below_lsb) != '0) || overflow_o;

  // Saturate or go to infinity on overflow, by rounding direction
  assign infinity = {sign_q, exp_max, {ManW{1'b0}}};
  assign max_finite = {sign_q, exp_max - 1'b1, {ManW{1'b1}}};

  always_comb begin
    unique case (rm_q)
      RM_RTZ:  overflow_value = max_finite;
      RM_RDN:  overflow_value = sign_q ? infinity : max_finite;
      RM_RUP:  overflow_value = sign_q ? max_finite : infinity;
      default: overflow_value = infinity;
    endcase
  end

  assign result_o = overflow_o ? overflow_value : {sign_q, exp_field, sig[ManW-1:0]};

`ifndef SYNTHESIS
  // The smaller operand is never below the minimum exponent
  far_swap_order :
  assert property (@(posedge clk_i) enable_i |-> exp_diff_i < big_exp_i);
`endif

endmodule

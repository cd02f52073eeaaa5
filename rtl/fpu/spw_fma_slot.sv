// One element of the packed FMA

module spw_fma_slot
  import spw_fp_pkg::*;
#(
    parameter fp_fmt_e Fmt = FMT_F32,
    localparam int unsigned ExpW = (Fmt == FMT_F16) ? F16_EXP_W : (Fmt == FMT_F32) ? F32_EXP_W : F64_EXP_W,
    localparam int unsigned ManW = (Fmt == FMT_F16) ? F16_MAN_W : (Fmt == FMT_F32) ? F32_MAN_W : F64_MAN_W,
    localparam int unsigned Width = 1 + ExpW + ManW,
    localparam int unsigned Precision = ManW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] advance_i,
    input logic narrow_i,
    input rm_e rm_i,
    input logic has_addend_i,
    input logic negate_product_i,
    input logic negate_addend_i,
    input logic [Width-1:0] multiplier_i,
    input logic [Width-1:0] multiplicand_i,
    input logic [Width-1:0] addend_i,
    output logic [Precision-1:0] multiplier_significand_o,
    output logic [Precision-1:0] multiplicand_significand_o,
    input logic [2*Precision-1:0] product_i,
    output logic [Width-1:0] result_o,
    output fflags_t flags_o
);

  localparam bit Widening = (Fmt != FMT_F16);
  localparam int unsigned NarrowExpW = (Fmt == FMT_F64) ? F32_EXP_W : F16_EXP_W;
  localparam int unsigned NarrowManW = (Fmt == FMT_F64) ? F32_MAN_W : F16_MAN_W;
  localparam int signed Bias = (1 << (ExpW - 1)) - 1;
  // Three guard bits below the product are enough. A nonzero product with one normal input has at
  // least Precision significant bits, and a product of two subnormals lies below every rounding
  // position.
  localparam int unsigned Guard = 3;
  localparam int unsigned FrameW = 3 * Precision + Guard + 5;
  localparam int unsigned MagnitudeW = FrameW - 1;
  localparam int unsigned ShiftW = $clog2(FrameW);
  localparam int unsigned ExtW = ExpW + 3;
  localparam int signed MaxShift = FrameW - 2;

  typedef logic signed [ExtW-1:0] exp_t;

  // Decoded operands
  logic mul_sign;
  logic [ExpW-1:0] mul_exponent;
  logic mul_zero;
  logic mul_inf;
  logic mul_nan;
  logic mul_snan;
  logic cand_sign;
  logic [ExpW-1:0] cand_exponent;
  logic cand_zero;
  logic cand_inf;
  logic cand_nan;
  logic cand_snan;
  logic add_sign_raw;
  logic [ExpW-1:0] add_exponent_raw;
  logic [Precision-1:0] add_significand_raw;
  logic unused_add_zero;
  logic add_inf_raw;
  logic add_nan_raw;
  logic add_snan_raw;

  spw_fma_unpack #(
      .ExpW(ExpW),
      .ManW(ManW),
      .Widening(Widening),
      .NarrowExpW(NarrowExpW),
      .NarrowManW(NarrowManW)
  ) u_unpack_multiplier (
      .operand_i(multiplier_i),
      .narrow_i(narrow_i),
      .sign_o(mul_sign),
      .exponent_o(mul_exponent),
      .significand_o(multiplier_significand_o),
      .zero_o(mul_zero),
      .inf_o(mul_inf),
      .nan_o(mul_nan),
      .snan_o(mul_snan)
  );

  spw_fma_unpack #(
      .ExpW(ExpW),
      .ManW(ManW),
      .Widening(Widening),
      .NarrowExpW(NarrowExpW),
      .NarrowManW(NarrowManW)
  ) u_unpack_multiplicand (
      .operand_i(multiplicand_i),
      .narrow_i(narrow_i),
      .sign_o(cand_sign),
      .exponent_o(cand_exponent),
      .significand_o(multiplicand_significand_o),
      .zero_o(cand_zero),
      .inf_o(cand_inf),
      .nan_o(cand_nan),
      .snan_o(cand_snan)
  );

  // Decode the addend at the wide format
  spw_fma_unpack #(
      .ExpW(ExpW),
      .ManW(ManW),
      .Widening(1'b0),
      .NarrowExpW(NarrowExpW),
      .NarrowManW(NarrowManW)
  ) u_unpack_addend (
      .operand_i(addend_i),
      .narrow_i(1'b0),
      .sign_o(add_sign_raw),
      .exponent_o(add_exponent_raw),
      .significand_o(add_significand_raw),
      .zero_o(unused_add_zero),
      .inf_o(add_inf_raw),
      .nan_o(add_nan_raw),
      .snan_o(add_snan_raw)
  );

  // Stage 1, classify and place the addend
  logic product_sign;
  logic addend_sign;
  logic [ExpW-1:0] add_exponent;
  logic [Precision-1:0] add_significand;
  logic add_inf;
  logic add_nan;
  logic product_zero;
  logic product_inf;
  logic invalid;
  logic result_nan;
  logic result_inf;
  logic inf_sign;
  exp_t product_exponent;
  exp_t shift_distance;
  logic clamp;
  exp_t top_exponent;
  logic [ShiftW-1:0] shift;

  // Drop the addend of a plain multiply, which then adds a zero of the product sign
  assign product_sign = mul_sign ^ cand_sign ^ negate_product_i;
  assign addend_sign = has_addend_i ? (add_sign_raw ^ negate_addend_i) : product_sign;
  assign add_exponent = has_addend_i ? add_exponent_raw : ExpW'(1);
  assign add_significand = has_addend_i ? add_significand_raw : '0;
  assign add_inf = has_addend_i && add_inf_raw;
  assign add_nan = has_addend_i && add_nan_raw;

  // Classify the result. Infinity times zero is invalid even beside a quiet NaN addend.
  assign product_zero = mul_zero || cand_zero;
  assign product_inf = (mul_inf || cand_inf) && !mul_nan && !cand_nan;
  assign invalid = mul_snan || cand_snan || (has_addend_i && add_snan_raw) ||
      (product_inf && product_zero) ||
      (product_inf && add_inf && (product_sign != addend_sign));
  assign result_nan = mul_nan || cand_nan || add_nan || invalid;
  assign result_inf = !result_nan && (product_inf || add_inf);
  assign inf_sign = product_inf ? product_sign : addend_sign;

  // Place the addend against the product, or put it on top when the product is far below it or zero
  assign product_exponent = exp_t'(mul_exponent) + exp_t'(cand_exponent) - exp_t'(Bias);
  assign shift_distance = product_exponent - exp_t'(add_exponent) + exp_t'(Precision + 4);
  assign clamp = product_zero || (shift_distance <= 0);
  assign top_exponent = clamp ? exp_t'(add_exponent) + exp_t'(1) :
      product_exponent + exp_t'(Precision + 5);
  assign shift = clamp ? '0 : (shift_distance > exp_t'(MaxShift)) ? ShiftW'(MaxShift) :
      ShiftW'(shift_distance);

  logic [Precision-1:0] s2_add_significand;
  logic [ShiftW-1:0] s2_shift;
  exp_t s2_top_exponent;
  logic s2_product_sign;
  logic s2_addend_sign;
  logic s2_subtract;
  rm_e s2_rm;
  logic s2_result_nan;
  logic s2_result_inf;
  logic s2_inf_sign;
  logic s2_invalid;

  always_ff @(posedge clk_i) begin
    if (advance_i[0]) begin
      s2_add_significand <= add_significand;
      s2_shift <= shift;
      s2_top_exponent <= top_exponent;
      s2_product_sign <= product_sign;
      s2_addend_sign <= addend_sign;
      s2_subtract <= product_sign != addend_sign;
      s2_rm <= rm_i;
      s2_result_nan <= result_nan;
      s2_result_inf <= result_inf;
      s2_inf_sign <= inf_sign;
      s2_invalid <= invalid;
    end
  end

  // Stage 2, align the addend
  logic [FrameW-1:0] aligned;
  logic aligned_sticky;

  spw_fma_align #(
      .Precision(Precision),
      .FrameW(FrameW),
      .ShiftW(ShiftW)
  ) u_align (
      .significand_i(s2_add_significand),
      .shift_i(s2_shift),
      .aligned_o(aligned),
      .sticky_o(aligned_sticky)
  );

  logic [FrameW-1:0] s3_addend_operand;
  logic s3_subtract;
  logic s3_sticky;
  exp_t s3_top_exponent;
  logic s3_product_sign;
  logic s3_addend_sign;
  rm_e s3_rm;
  logic s3_result_nan;
  logic s3_result_inf;
  logic s3_inf_sign;
  logic s3_invalid;

  // Register the addend, inverted for an effective subtraction
  always_ff @(posedge clk_i) begin
    if (advance_i[1]) begin
      s3_addend_operand <= s2_subtract ? ~aligned : aligned;
      s3_subtract <= s2_subtract;
      s3_sticky <= aligned_sticky;
      s3_top_exponent <= s2_top_exponent;
      s3_product_sign <= s2_product_sign;
      s3_addend_sign <= s2_addend_sign;
      s3_rm <= s2_rm;
      s3_result_nan <= s2_result_nan;
      s3_result_inf <= s2_result_inf;
      s3_inf_sign <= s2_inf_sign;
      s3_invalid <= s2_invalid;
    end
  end

  // Stage 3, add with the reversed difference alongside
  logic [FrameW-1:0] product_frame;
  logic [FrameW-1:0] sum;
  logic [MagnitudeW-1:0] reverse_difference;
  logic negative;
  logic [MagnitudeW-1:0] magnitude;
  logic result_sign;
  logic [MagnitudeW-1:0] floor_marker;

  assign product_frame = {(FrameW - 2 * Precision - Guard)'(0), product_i, Guard'(0)};

  // Subtract the addend from the product and the reverse at once. An addend with bits below the frame
  // is one more than its frame part when subtracted, so the carry-in is dropped and the sticky bit
  // stands for the remainder.
  spw_fma_adder #(
      .Width(FrameW)
  ) u_sum (
      .a_i(product_frame),
      .b_i(s3_addend_operand),
      .carry_i(s3_subtract && !s3_sticky),
      .sum_o(sum)
  );

  spw_fma_adder #(
      .Width(MagnitudeW)
  ) u_reverse (
      .a_i(~s3_addend_operand[MagnitudeW-1:0]),
      .b_i(~product_frame[MagnitudeW-1:0]),
      .carry_i(1'b1),
      .sum_o(reverse_difference)
  );

  assign negative = s3_subtract && sum[FrameW-1];
  assign magnitude = negative ? reverse_difference : sum[MagnitudeW-1:0];
  assign result_sign = negative ? s3_addend_sign : s3_product_sign;

  // Mark the position of the minimum exponent for the normalizer
  always_comb begin
    exp_t limit;
    limit = s3_top_exponent - exp_t'(1);
    floor_marker = '0;
    for (int unsigned index = 0; index < MagnitudeW; index++) begin
      if (limit == exp_t'(MagnitudeW - 1 - index)) begin
        floor_marker[index] = 1'b1;
      end
    end
  end

  logic [MagnitudeW-1:0] s4_magnitude;
  logic [MagnitudeW-1:0] s4_floor_marker;
  logic s4_sticky;
  exp_t s4_top_exponent;
  logic s4_sign;
  logic s4_subtract;
  rm_e s4_rm;
  logic s4_result_nan;
  logic s4_result_inf;
  logic s4_inf_sign;
  logic s4_invalid;

  always_ff @(posedge clk_i) begin
    if (advance_i[2]) begin
      s4_magnitude <= magnitude;
      s4_floor_marker <= floor_marker;
      s4_sticky <= s3_sticky;
      s4_top_exponent <= s3_top_exponent;
      s4_sign <= result_sign;
      s4_subtract <= s3_subtract;
      s4_rm <= s3_rm;
      s4_result_nan <= s3_result_nan;
      s4_result_inf <= s3_result_inf;
      s4_inf_sign <= s3_inf_sign;
      s4_invalid <= s3_invalid;
    end
  end

  // Stage 4, normalize
  logic zero_sign;
  logic [Precision-1:0] normal_significand;
  logic normal_round;
  logic normal_guard;
  logic normal_sticky;
  exp_t normal_exponent;

  spw_fma_normalize #(
      .Precision(Precision),
      .MagnitudeW(MagnitudeW),
      .ExtW(ExtW)
  ) u_normalize (
      .magnitude_i(s4_magnitude),
      .floor_marker_i(s4_floor_marker),
      .sticky_i(s4_sticky),
      .top_exponent_i(s4_top_exponent),
      .significand_o(normal_significand),
      .round_o(normal_round),
      .guard_o(normal_guard),
      .sticky_o(normal_sticky),
      .exponent_o(normal_exponent)
  );

  // Give an exact zero sum of opposite terms the sign of the rounding direction
  assign zero_sign = (s4_magnitude == '0 && !s4_sticky && s4_subtract) ? (s4_rm == RM_RDN) :
      s4_sign;

  logic [Precision-1:0] s5_significand;
  logic s5_round;
  logic s5_guard;
  logic s5_sticky;
  exp_t s5_exponent;
  logic s5_sign;
  rm_e s5_rm;
  logic s5_result_nan;
  logic s5_result_inf;
  logic s5_inf_sign;
  logic s5_invalid;

  always_ff @(posedge clk_i) begin
    if (advance_i[3]) begin
      s5_significand <= normal_significand;
      s5_round <= normal_round;
      s5_guard <= normal_guard;
      s5_sticky <= normal_sticky;
      s5_exponent <= normal_exponent;
      s5_sign <= zero_sign;
      s5_rm <= s4_rm;
      s5_result_nan <= s4_result_nan;
      s5_result_inf <= s4_result_inf;
      s5_inf_sign <= s4_inf_sign;
      s5_invalid <= s4_invalid;
    end
  end

  // Stage 5, round and select special results
  logic [Width-1:0] rounded;
  logic overflow;
  logic underflow;
  logic inexact;

  spw_fma_round #(
      .ExpW(ExpW),
      .ManW(ManW),
      .ExtW(ExtW)
  ) u_round (
      .rm_i(s5_rm),
      .sign_i(s5_sign),
      .exponent_i(s5_exponent),
      .significand_i(s5_significand),
      .round_i(s5_round),
      .guard_i(s5_guard),
      .sticky_i(s5_sticky),
      .result_o(rounded),
      .overflow_o(overflow),
      .underflow_o(underflow),
      .inexact_o(inexact)
  );

  always_comb begin
    flags_o = '0;
    if (s5_result_nan) begin
      result_o   = {1'b0, {ExpW{1'b1}}, 1'b1, (ManW - 1)'(0)};
      flags_o.nv = s5_invalid;
    end else if (s5_result_inf) begin
      result_o = {s5_inf_sign, {ExpW{1'b1}}, ManW'(0)};
    end else begin
      result_o   = rounded;
      flags_o.of = overflow;
      flags_o.uf = underflow;
      flags_o.nx = inexact;
    end
  end

`ifndef SYNTHESIS
  // The frame top never lies below the minimum exponent, so normalization never shifts right
  frame_above_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i[0] && !result_nan && !result_inf |-> top_exponent >= exp_t'(2));
  normalized_or_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i[3] && !s4_result_nan && !s4_result_inf |->
      normal_significand[Precision-1] || normal_exponent == exp_t'(1) || s4_magnitude == '0);
`endif

endmodule

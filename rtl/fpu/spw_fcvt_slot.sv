// Conversion slot

module spw_fcvt_slot
  import spw_fp_pkg::*;
#(
    parameter  int unsigned DstW = 32,
    localparam int unsigned SrcW = (2 * DstW > 64) ? 64 : 2 * DstW
) (
    input logic clk_i,
    input logic load_i,
    input logic advance_i,
    input logic [SrcW-1:0] source_i,
    input logic src_int_i,
    input logic src_signed_i,
    input logic src_half_i,
    input logic src_double_i,
    input logic dst_int_i,
    input logic dst_signed_i,
    input rm_e rm_i,
    input logic rod_i,
    input logic bf16_i,
    output logic [DstW-1:0] result_o,
    output fflags_t flags_o
);

  localparam int unsigned CalcW = 13;
  localparam int unsigned AlignW = SrcW + 2;
  localparam int unsigned ShiftW = $clog2(AlignW + 1);
  localparam int unsigned CountW = $clog2(SrcW + 1);
  localparam int unsigned HalfW = DstW / 2;
  localparam int unsigned DoubleW = 2 * DstW;
  localparam int unsigned SpareHalf = SrcW - HalfW;
  localparam int unsigned SpareSame = SrcW - DstW;
  localparam int unsigned SpareDouble = (DoubleW <= SrcW) ? SrcW - DoubleW : 0;

  // Formats that exist at this slot width
  localparam bit HasHalfFp = (HalfW >= 16);
  localparam bit HasSameFp = (DstW >= 16);
  localparam bit HasDoubleFp = (DoubleW <= 64);
  localparam bit HasFpDst = (DstW >= 16);
  localparam bit HasIntSrc = (DstW >= 16);
  localparam bit HasBf16Src = (DstW == 32);
  localparam bit HasBf16Dst = (DstW == 16);

  // Destination format, with a placeholder where the slot only produces integers
  localparam int unsigned DstExpW = (DstW == 64) ? 11 : (DstW == 32) ? 8 : 5;
  localparam int unsigned DstManW = (DstW == 64) ? 52 : (DstW == 32) ? 23 : 10;
  localparam int unsigned DstP = DstManW + 1;
  localparam int signed DstBias = (1 << (DstExpW - 1)) - 1;
  localparam int signed DstExpMax = (1 << DstExpW) - 1;
  localparam int unsigned Bf16P = BF16_MAN_W + 1;
  localparam int signed Bf16Bias = (1 << (BF16_EXP_W - 1)) - 1;
  localparam int signed Bf16ExpMax = (1 << BF16_EXP_W) - 1;

  typedef logic signed [CalcW-1:0] calc_t;

  function automatic int unsigned exp_width(input int unsigned width);
    return (width == 64) ? 11 : (width == 32) ? 8 : 5;
  endfunction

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

  // Stage 1

  logic [2:0] fp_sign;
  calc_t [2:0] fp_exp;
  logic [2:0][SrcW-1:0] fp_sig;
  logic [2:0] fp_zero;
  logic [2:0] fp_inf;
  logic [2:0] fp_nan;
  logic [2:0] fp_snan;

  // Decode each source format of this width
  for (genvar size = 0; size < 3; size++) begin : g_fp_src
    localparam int unsigned Width = (size == 0) ? HalfW : (size == 1) ? DstW : DoubleW;
    localparam bit Exists = (size == 0) ? HasHalfFp : (size == 1) ? HasSameFp : HasDoubleFp;
    if (Exists) begin : g_exists
      localparam int unsigned ExpW = exp_width(Width);
      spw_fcvt_unpack #(
          .ExpW (ExpW),
          .ManW (Width - 1 - ExpW),
          .SigW (SrcW),
          .CalcW(CalcW)
      ) u_unpack (
          .operand_i    (source_i[Width-1:0]),
          .sign_o       (fp_sign[size]),
          .exponent_o   (fp_exp[size]),
          .significand_o(fp_sig[size]),
          .zero_o       (fp_zero[size]),
          .inf_o        (fp_inf[size]),
          .nan_o        (fp_nan[size]),
          .snan_o       (fp_snan[size])
      );
    end else begin : g_absent
      assign fp_sign[size] = 1'b0;
      assign fp_exp[size]  = '0;
      assign fp_sig[size]  = '0;
      assign fp_zero[size] = 1'b1;
      assign fp_inf[size]  = 1'b0;
      assign fp_nan[size]  = 1'b0;
      assign fp_snan[size] = 1'b0;
    end
  end

  logic [1:0] src_size;
  logic src_int;
  logic dst_int;
  logic bf16_src;
  logic bf16_dst;

  // Read a BF16 source as the FP32 that the unit built from it
  assign bf16_src = HasBf16Src && bf16_i;
  assign bf16_dst = HasBf16Dst && bf16_i;
  assign src_size = src_double_i ? 2'd2 : (src_half_i && !bf16_src) ? 2'd0 : 2'd1;
  assign src_int  = src_int_i && HasIntSrc;
  assign dst_int  = dst_int_i || !HasFpDst;

  logic [SrcW-1:0] int_value;
  logic int_negative;
  logic [SrcW-1:0] int_magnitude;

  // Extend the integer source to the slot width
  always_comb begin
    logic [SrcW-1:0] raised;
    int unsigned spare;
    spare = (src_size == 2'd0) ? SpareHalf : (src_size == 2'd1) ? SpareSame : SpareDouble;
    raised = source_i << spare;
    int_value = src_signed_i ? SrcW'($signed(raised) >>> spare) : raised >> spare;
  end

  assign int_negative  = src_signed_i && int_value[SrcW-1];
  assign int_magnitude = int_negative ? -int_value : int_value;

  logic sign;
  calc_t exponent;
  logic [SrcW-1:0] significand;
  logic zero;
  logic infinite;
  logic nan;
  logic snan;

  // Choose the source, integers carrying the exponent of their MSB
  always_comb begin
    if (src_int) begin
      sign = int_negative;
      exponent = calc_t'(SrcW - 1);
      significand = int_magnitude;
      zero = (int_value == '0);
      infinite = 1'b0;
      nan = 1'b0;
      snan = 1'b0;
    end else begin
      sign = fp_sign[src_size];
      exponent = fp_exp[src_size];
      significand = fp_sig[src_size];
      zero = fp_zero[src_size];
      infinite = fp_inf[src_size];
      nan = fp_nan[src_size];
      snan = fp_snan[src_size];
    end
  end

  calc_t int_shift;
  calc_t narrow_shift;
  logic use_right;
  logic tiny;
  logic huge;
  logic [ShiftW-1:0] right_shift;

  // Place the integer point or the destination's minimum exponent with a right shift
  assign int_shift = calc_t'(SrcW - 1) - exponent;
  assign narrow_shift = (bf16_dst ? calc_t'(1 - Bf16Bias) : calc_t'(1 - DstBias)) - exponent;
  assign use_right = dst_int || (!src_int && (src_double_i || bf16_src));

  // Count an FP32 subnormal as tiny for BF16, since it already sits at the minimum exponent
  assign tiny = !dst_int && !src_int && src_double_i &&
      ((narrow_shift > 0) || (bf16_dst && !significand[SrcW-1]));
  assign huge = (exponent >= calc_t'(DstW));

  // Clamp the shift to the aligned width
  always_comb begin
    calc_t shift;
    shift = dst_int ? int_shift : narrow_shift;
    if (shift <= 0) begin
      right_shift = '0;
    end else if (shift >= calc_t'(AlignW)) begin
      right_shift = ShiftW'(AlignW);
    end else begin
      right_shift = ShiftW'(shift);
    end
  end

  logic s1_sign;
  calc_t s1_exponent;
  logic [SrcW-1:0] s1_significand;
  logic s1_zero;
  logic s1_infinite;
  logic s1_nan;
  logic s1_snan;
  logic s1_use_right;
  logic s1_tiny;
  logic s1_huge;
  logic [ShiftW-1:0] s1_right_shift;
  logic s1_dst_int;
  logic s1_dst_signed;
  rm_e s1_rm;
  logic s1_rod;
  logic s1_bf16_dst;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      s1_sign <= sign;
      s1_exponent <= exponent;
      s1_significand <= significand;
      s1_zero <= zero;
      s1_infinite <= infinite;
      s1_nan <= nan;
      s1_snan <= snan;
      s1_use_right <= use_right;
      s1_tiny <= tiny;
      s1_huge <= huge;
      s1_right_shift <= right_shift;
      s1_dst_int <= dst_int;
      s1_dst_signed <= dst_signed_i;
      s1_rm <= rm_i;
      s1_rod <= rod_i;
      s1_bf16_dst <= bf16_dst;
    end
  end

  // Stage 2

  logic [CountW-1:0] leading;
  logic [SrcW-1:0] normalized;
  logic unused_zero;

  // Normalize integers and subnormals
  spw_fp_add_lzc #(
      .Width(SrcW)
  ) u_lzc (
      .data_i (s1_significand),
      .count_o(leading),
      .zero_o (unused_zero)
  );

  assign normalized = s1_significand << leading;

  logic [AlignW-1:0] shifted;
  logic [AlignW-1:0] lost;

  // Shift right, keeping the bits that fall off for the sticky bit
  assign {shifted, lost} = {s1_significand, 2'b00, AlignW'(0)} >> s1_right_shift;

  logic fine_carry;

  // Round one binade below the normal range at full precision, for tininess after rounding
  always_comb begin
    logic fine_round;
    logic fine_sticky;
    fine_round = s1_significand[SrcW-1-DstP];
    fine_sticky = |s1_significand[SrcW-2-DstP:0];
    fine_carry = (s1_right_shift == ShiftW'(1)) && (&s1_significand[SrcW-1-:DstP]) &&
        round_up(s1_rm, s1_rod, s1_sign, 1'b1, fine_round, fine_sticky);
  end

  logic bf16_fine_carry;

  // Round a BF16 result from an FP32 subnormal at full precision in the same way
  always_comb begin
    logic bf16_round;
    logic bf16_sticky;
    bf16_round = s1_significand[SrcW-2-Bf16P];
    bf16_sticky = |s1_significand[SrcW-3-Bf16P:0];
    bf16_fine_carry = s1_tiny && (&s1_significand[SrcW-2-:Bf16P]) &&
        round_up(s1_rm, s1_rod, s1_sign, 1'b1, bf16_round, bf16_sticky);
  end

  calc_t biased;

  // Bias the exponent for the destination format
  always_comb begin
    if (!s1_use_right) begin
      biased = s1_exponent - calc_t'(leading) + calc_t'(DstBias);
    end else if (s1_tiny) begin
      biased = calc_t'(1);
    end else begin
      biased = s1_exponent + (s1_bf16_dst ? calc_t'(Bf16Bias) : calc_t'(DstBias));
    end
  end

  logic [AlignW-1:0] s2_aligned;
  logic s2_sticky;
  calc_t s2_biased;
  logic s2_exp_over;
  logic s2_exp_top;
  logic s2_fine_carry;
  logic s2_sign;
  logic s2_zero;
  logic s2_infinite;
  logic s2_nan;
  logic s2_snan;
  logic s2_tiny;
  logic s2_huge;
  logic s2_dst_int;
  logic s2_dst_signed;
  rm_e s2_rm;
  logic s2_rod;
  logic s2_bf16_dst;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_aligned <= s1_use_right ? shifted : {normalized, 2'b00};
      s2_sticky <= s1_use_right && (|lost);
      s2_biased <= biased;
      s2_exp_over <= biased >= (s1_bf16_dst ? calc_t'(Bf16ExpMax) : calc_t'(DstExpMax));
      s2_exp_top <= biased == (s1_bf16_dst ? calc_t'(Bf16ExpMax - 1) : calc_t'(DstExpMax - 1));
      s2_fine_carry <= s1_bf16_dst ? bf16_fine_carry : fine_carry;
      s2_sign <= s1_sign;
      s2_zero <= s1_zero;
      s2_infinite <= s1_infinite;
      s2_nan <= s1_nan;
      s2_snan <= s1_snan;
      s2_tiny <= s1_tiny;
      s2_huge <= s1_huge;
      s2_dst_int <= s1_dst_int;
      s2_dst_signed <= s1_dst_signed;
      s2_rm <= s1_rm;
      s2_rod <= s1_rod;
      s2_bf16_dst <= s1_bf16_dst;
    end
  end

  // Stage 3

  logic [DstW-1:0] fp_result;
  fflags_t fp_flags;

  if (HasFpDst) begin : g_fp_dst
    spw_fcvt_pack #(
        .ExpW  (DstExpW),
        .ManW  (DstManW),
        .AlignW(AlignW),
        .CalcW (CalcW)
    ) u_pack (
        .aligned_i   (s2_aligned),
        .sticky_i    (s2_sticky),
        .biased_i    (s2_biased),
        .exp_over_i  (s2_exp_over),
        .exp_top_i   (s2_exp_top),
        .fine_carry_i(s2_fine_carry),
        .sign_i      (s2_sign),
        .zero_i      (s2_zero),
        .infinite_i  (s2_infinite),
        .nan_i       (s2_nan),
        .snan_i      (s2_snan),
        .tiny_i      (s2_tiny),
        .rm_i        (s2_rm),
        .rod_i       (s2_rod),
        .result_o    (fp_result),
        .flags_o     (fp_flags)
    );
  end else begin : g_int_only
    logic unused_fp;
    assign unused_fp = ^{s2_aligned[AlignW-1:DstW+2], s2_biased, s2_exp_over, s2_exp_top,
                         s2_fine_carry, s2_snan, s2_tiny};
    assign fp_result = '0;
    assign fp_flags = '0;
  end

  logic [DstW-1:0] bf16_result;
  fflags_t bf16_flags;

  // Pack a BF16 result in the FP32 exponent range. The narrowing has no round-to-odd form.
  if (HasBf16Dst) begin : g_bf16_dst
    spw_fcvt_pack #(
        .ExpW  (BF16_EXP_W),
        .ManW  (BF16_MAN_W),
        .AlignW(AlignW),
        .CalcW (CalcW)
    ) u_pack (
        .aligned_i   (s2_aligned),
        .sticky_i    (s2_sticky),
        .biased_i    (s2_biased),
        .exp_over_i  (s2_exp_over),
        .exp_top_i   (s2_exp_top),
        .fine_carry_i(s2_fine_carry),
        .sign_i      (s2_sign),
        .zero_i      (s2_zero),
        .infinite_i  (s2_infinite),
        .nan_i       (s2_nan),
        .snan_i      (s2_snan),
        .tiny_i      (s2_tiny),
        .rm_i        (s2_rm),
        .rod_i       (1'b0),
        .result_o    (bf16_result),
        .flags_o     (bf16_flags)
    );
  end else begin : g_no_bf16_dst
    assign bf16_result = '0;
    assign bf16_flags  = '0;
  end

  logic [DstW-1:0] int_result;
  fflags_t int_flags;

  // Round and saturate an integer result
  always_comb begin
    logic [DstW-1:0] magnitude;
    logic round;
    logic sticky;
    logic increment;
    logic [DstW-1:0] sum;
    logic all_ones;
    logic low_ones;
    logic low_any;
    logic invalid;
    logic [DstW-1:0] limit;
    magnitude = s2_aligned[DstW+1:2];
    round = s2_aligned[1];
    sticky = s2_aligned[0] || s2_sticky;
    increment = round_up(s2_rm, s2_rod, s2_sign, magnitude[0], round, sticky);
    sum = s2_sign ? ~magnitude + DstW'(!increment) : magnitude + DstW'(increment);
    all_ones = &magnitude;
    low_ones = &magnitude[DstW-2:0];
    low_any = |magnitude[DstW-2:0];

    // Check the range after rounding
    if (s2_nan || s2_infinite || s2_huge) begin
      invalid = 1'b1;
    end else if (!s2_dst_signed) begin
      invalid = s2_sign ? (magnitude[DstW-1] || low_any || increment) : (all_ones && increment);
    end else begin
      invalid = s2_sign ? (magnitude[DstW-1] && (low_any || increment)) :
          (magnitude[DstW-1] || (low_ones && increment));
    end

    // Saturate towards the sign, NaN counting as positive
    if (s2_sign && !s2_nan) begin
      limit = s2_dst_signed ? {1'b1, {(DstW - 1) {1'b0}}} : '0;
    end else begin
      limit = s2_dst_signed ? {1'b0, {(DstW - 1) {1'b1}}} : '1;
    end

    int_flags = '0;
    if (invalid) begin
      int_result   = limit;
      int_flags.nv = 1'b1;
    end else if (s2_zero) begin
      int_result = '0;
    end else begin
      int_result   = sum;
      int_flags.nx = round || sticky;
    end
  end

  assign result_o = s2_dst_int ? int_result : s2_bf16_dst ? bf16_result : fp_result;
  assign flags_o  = s2_dst_int ? int_flags : s2_bf16_dst ? bf16_flags : fp_flags;

endmodule

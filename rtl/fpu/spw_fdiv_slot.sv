// Divide and square root slot

module spw_fdiv_slot
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
#(
    parameter fp_fmt_e Fmt = FMT_F64,
    localparam int unsigned SlotW = (Fmt == FMT_F64) ? 64 : ((Fmt == FMT_F32) ? 32 : 16),
    localparam int unsigned Precision = (Fmt == FMT_F64) ? F64_MAN_W + 1 :
        ((Fmt == FMT_F32) ? F32_MAN_W + 1 : F16_MAN_W + 1),
    localparam int unsigned ExpW = (Fmt == FMT_F64) ? F64_EXP_W + 3 :
        ((Fmt == FMT_F32) ? F32_EXP_W + 3 : F16_EXP_W + 3),
    localparam int unsigned Latency = (Fmt == FMT_F64) ? FDIV_LATENCY_F64 :
        ((Fmt == FMT_F32) ? FDIV_LATENCY_F32 : FDIV_LATENCY_F16),
    localparam int unsigned Digits = 2 * (Latency - 5),
    localparam int unsigned FracW = (Precision + 8 > 2 * Digits + 1) ? Precision + 8 : 2 * Digits + 1
) (
    input logic clk_i,
    input logic unpack_i,
    input logic scale_i,
    input logic first_i,
    input logic iterate_i,
    input logic final_i,
    input logic round_i,
    input logic sqrt_i,
    input fp_fmt_e fmt_i,
    input rm_e rm_i,
    input logic [SlotW-1:0] a_i,
    input logic [SlotW-1:0] b_i,
    output logic [SlotW-1:0] result_o,
    output fflags_t flags_o
);

  localparam int unsigned ResidualW = FracW + 3;
  localparam int unsigned RootW = FracW + 2;
  localparam int unsigned ShiftW = $clog2(FracW + Precision);

  // Run formats wider than the slot as its own, since their result is dropped
  fp_fmt_e fmt;

  if (Fmt == FMT_F64) begin : gen_any_format
    assign fmt = fmt_i;
  end else begin : gen_narrow_format
    assign fmt = (fmt_i > Fmt) ? Fmt : fmt_i;
  end

  // Format geometry
  int unsigned precision;
  logic signed [ExpW-1:0] bias;
  logic [SlotW-1:0] quiet_nan;
  logic [SlotW-1:0] infinity;
  logic [SlotW-1:0] sign_mask;

  always_comb begin
    precision = F16_MAN_W + 1;
    bias = ExpW'(15);
    quiet_nan = SlotW'(F16_QNAN);
    infinity = SlotW'(16'h7c00);
    sign_mask = SlotW'(16'h8000);
    if (Fmt != FMT_F16 && fmt == FMT_F32) begin
      precision = F32_MAN_W + 1;
      bias = ExpW'(127);
      quiet_nan = SlotW'(F32_QNAN);
      infinity = SlotW'(32'h7f80_0000);
      sign_mask = SlotW'(32'h8000_0000);
    end
    if (Fmt == FMT_F64 && fmt == FMT_F64) begin
      precision = F64_MAN_W + 1;
      bias = ExpW'(1023);
      quiet_nan = SlotW'(F64_QNAN);
      infinity = SlotW'(64'h7ff0_0000_0000_0000);
      sign_mask = SlotW'(64'h8000_0000_0000_0000);
    end
  end

  // Unpack both operands
  logic a_sign;
  logic b_sign;
  logic signed [ExpW-1:0] a_exponent;
  logic signed [ExpW-1:0] b_exponent;
  logic [Precision-1:0] a_significand;
  logic [Precision-1:0] b_significand;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic a_snan;
  logic b_snan;

  spw_fdiv_unpack #(
      .Fmt(Fmt),
      .SlotW(SlotW),
      .Precision(Precision),
      .ExpW(ExpW)
  ) u_unpack_a (
      .fmt_i(fmt),
      .element_i(a_i),
      .sign_o(a_sign),
      .exponent_o(a_exponent),
      .significand_o(a_significand),
      .zero_o(a_zero),
      .inf_o(a_inf),
      .nan_o(a_nan),
      .snan_o(a_snan)
  );

  spw_fdiv_unpack #(
      .Fmt(Fmt),
      .SlotW(SlotW),
      .Precision(Precision),
      .ExpW(ExpW)
  ) u_unpack_b (
      .fmt_i(fmt),
      .element_i(b_i),
      .sign_o(b_sign),
      .exponent_o(b_exponent),
      .significand_o(b_significand),
      .zero_o(b_zero),
      .inf_o(b_inf),
      .nan_o(b_nan),
      .snan_o(b_snan)
  );

  // Resolve zeros, infinities and NaNs
  logic special;
  logic [SlotW-1:0] special_result;
  logic special_invalid;
  logic special_divide_by_zero;
  logic result_sign;
  logic [SlotW-1:0] signed_zero;

  assign result_sign = sqrt_i ? 1'b0 : a_sign ^ b_sign;
  assign signed_zero = (sqrt_i ? a_sign : result_sign) ? sign_mask : '0;

  always_comb begin
    special = 1'b1;
    special_result = quiet_nan;
    special_invalid = 1'b0;
    special_divide_by_zero = 1'b0;
    if (sqrt_i) begin
      if (a_nan) begin
        special_invalid = a_snan;
      end else if (a_zero) begin
        special_result = signed_zero;
      end else if (a_sign) begin
        special_invalid = 1'b1;
      end else if (a_inf) begin
        special_result = infinity;
      end else begin
        special = 1'b0;
      end
    end else begin
      if (a_nan || b_nan) begin
        special_invalid = a_snan || b_snan;
      end else if ((a_inf && b_inf) || (a_zero && b_zero)) begin
        special_invalid = 1'b1;
      end else if (a_inf || b_zero) begin
        special_result = infinity | signed_zero;
        special_divide_by_zero = !a_inf;
      end else if (a_zero || b_inf) begin
        special_result = signed_zero;
      end else begin
        special = 1'b0;
      end
    end
  end

  // Register the unpacked operands
  logic sign_q;
  logic special_q;
  logic [SlotW-1:0] special_result_q;
  logic special_invalid_q;
  logic special_divide_by_zero_q;
  logic [Precision-1:0] dividend_q;
  logic [Precision-1:0] divisor_q;
  logic signed [ExpW-1:0] exponent_q;
  logic odd_exponent_q;

  always_ff @(posedge clk_i) begin
    if (unpack_i) begin
      sign_q <= result_sign;
      special_q <= special;
      special_result_q <= special_result;
      special_invalid_q <= special_invalid;
      special_divide_by_zero_q <= special_divide_by_zero;
      dividend_q <= a_significand;
      divisor_q <= b_significand;
      exponent_q <= sqrt_i ? (a_exponent >>> 1) : (a_exponent - b_exponent);
      odd_exponent_q <= a_exponent[0];
    end
  end

  // Prescale the divisor and dividend, or seed the root
  logic [ResidualW-1:0] scaled_residual;
  logic [ResidualW-1:0] scaled_divisor;
  logic [RootW-1:0] seed_root;
  logic [RootW-1:0] seed_root_minus;
  logic quotient_low;

  spw_fdiv_prescale #(
      .Precision(Precision),
      .FracW(FracW)
  ) u_prescale (
      .sqrt_i(sqrt_i),
      .odd_exponent_i(odd_exponent_q),
      .dividend_i(dividend_q),
      .divisor_i(divisor_q),
      .residual_o(scaled_residual),
      .divisor_o(scaled_divisor),
      .root_o(seed_root),
      .root_minus_o(seed_root_minus),
      .quotient_low_o(quotient_low)
  );

  // Iterate twice per cycle
  logic [ResidualW-1:0] sum_q;
  logic [ResidualW-1:0] carry_q;
  logic [ResidualW-1:0] divisor_scaled_q;
  logic [RootW-1:0] root_q;
  logic [RootW-1:0] root_minus_q;
  logic [RootW-1:0] position_q;
  logic [ResidualW-1:0] middle_sum;
  logic [ResidualW-1:0] middle_carry;
  logic [RootW-1:0] middle_root;
  logic [RootW-1:0] middle_root_minus;
  logic [ResidualW-1:0] next_sum;
  logic [ResidualW-1:0] next_carry;
  logic [RootW-1:0] next_root;
  logic [RootW-1:0] next_root_minus;

  spw_fdiv_step #(
      .FracW(FracW)
  ) u_step_first (
      .sqrt_i(sqrt_i),
      .sum_i(sum_q),
      .carry_i(carry_q),
      .divisor_i(divisor_scaled_q),
      .root_i(root_q),
      .root_minus_i(root_minus_q),
      .position_i(position_q),
      .sum_o(middle_sum),
      .carry_o(middle_carry),
      .root_o(middle_root),
      .root_minus_o(middle_root_minus)
  );

  spw_fdiv_step #(
      .FracW(FracW)
  ) u_step_second (
      .sqrt_i(sqrt_i),
      .sum_i(middle_sum),
      .carry_i(middle_carry),
      .divisor_i(divisor_scaled_q),
      .root_i(middle_root),
      .root_minus_i(middle_root_minus),
      .position_i(position_q >> 2),
      .sum_o(next_sum),
      .carry_o(next_carry),
      .root_o(next_root),
      .root_minus_o(next_root_minus)
  );

  // Start the quotient digits at weight 1/4, and the root digits after the seed at 1/64
  always_ff @(posedge clk_i) begin
    if (scale_i) begin
      sum_q <= scaled_residual;
      carry_q <= '0;
      divisor_scaled_q <= scaled_divisor;
      root_q <= seed_root;
      root_minus_q <= seed_root_minus;
      position_q <= RootW'(1) << (sqrt_i ? FracW - 6 : FracW - 2);
    end else if (iterate_i) begin
      sum_q <= next_sum;
      carry_q <= next_carry;
      root_q <= next_root;
      root_minus_q <= next_root_minus;
      position_q <= position_q >> 4;
    end
  end

  // Fix the result exponent and the right shift for subnormal results
  logic quotient_low_q;
  logic signed [ExpW-1:0] result_exponent_q;
  logic signed [ExpW-1:0] minimum_exponent;
  logic signed [ExpW-1:0] below_minimum;
  logic [ShiftW-1:0] shift;
  logic [ShiftW-1:0] shift_q;
  logic tiny_q;
  logic signed [ExpW-1:0] biased_exponent_q;

  always_ff @(posedge clk_i) begin
    if (scale_i) begin
      quotient_low_q <= !sqrt_i && quotient_low;
      result_exponent_q <= exponent_q - ExpW'(!sqrt_i && quotient_low);
    end
  end

  assign minimum_exponent = ExpW'(1) - bias;
  assign below_minimum = minimum_exponent - result_exponent_q;

  always_comb begin
    shift = ShiftW'(Precision - precision);
    if (below_minimum > 0) begin
      if (below_minimum > ExpW'(FracW)) begin
        shift = shift + ShiftW'(FracW);
      end else begin
        shift = shift + ShiftW'(below_minimum);
      end
    end
  end

  // Register them in the first recurrence cycle, off the prescaling path
  always_ff @(posedge clk_i) begin
    if (first_i) begin
      shift_q <= shift;
      tiny_q <= below_minimum > 0;
      biased_exponent_q <= result_exponent_q + bias;
    end
  end

  // Resolve the last digit from the sign of the final residual
  logic [ResidualW-1:0] remainder;
  logic unused_remainder_carry;
  logic remainder_negative;
  logic remainder_nonzero;

  spw_fdiv_adder #(
      .Width(ResidualW)
  ) u_remainder (
      .a_i(sum_q),
      .b_i(carry_q),
      .carry_i(1'b0),
      .sum_o(remainder),
      .carry_o(unused_remainder_carry)
  );

  assign remainder_negative = remainder[ResidualW-1];
  assign remainder_nonzero  = |remainder;

  // Align the result with its leading one at the top, then shift it into place
  logic [FracW-1:0] aligned_root;
  logic [FracW-1:0] aligned_root_minus;
  logic [FracW-1:0] shifted_root;
  logic [FracW-1:0] shifted_root_minus;
  logic [FracW-1:0] lost_mask;
  logic lost_root;
  logic lost_root_minus;

  always_comb begin
    if (sqrt_i) begin
      aligned_root = root_q[FracW-1:0];
      aligned_root_minus = root_minus_q[FracW-1:0];
    end else if (quotient_low_q) begin
      aligned_root = root_q[FracW-1:0] << 2;
      aligned_root_minus = root_minus_q[FracW-1:0] << 2;
    end else begin
      aligned_root = root_q[FracW-1:0] << 1;
      aligned_root_minus = root_minus_q[FracW-1:0] << 1;
    end
  end

  assign lost_mask = ~({FracW{1'b1}} << shift_q);
  assign shifted_root = aligned_root >> shift_q;
  assign shifted_root_minus = aligned_root_minus >> shift_q;
  assign lost_root = |(aligned_root & lost_mask);
  assign lost_root_minus = |(aligned_root_minus & lost_mask);

  logic [Precision-1:0] significand_q;
  logic round_q;
  logic sticky_q;

  always_ff @(posedge clk_i) begin
    if (final_i) begin
      if (remainder_negative) begin
        significand_q <= shifted_root_minus[FracW-1-:Precision];
        round_q <= shifted_root_minus[FracW-Precision-1];
        sticky_q <= |shifted_root_minus[FracW-Precision-2:0] || lost_root_minus ||
            remainder_nonzero;
      end else begin
        significand_q <= shifted_root[FracW-1-:Precision];
        round_q <= shifted_root[FracW-Precision-1];
        sticky_q <= |shifted_root[FracW-Precision-2:0] || lost_root || remainder_nonzero;
      end
    end
  end

  // Round and pack
  logic [SlotW-1:0] rounded_result;
  logic overflow;
  logic underflow;
  logic inexact;

  spw_fdiv_round #(
      .Fmt(Fmt),
      .SlotW(SlotW),
      .Precision(Precision),
      .ExpW(ExpW)
  ) u_round (
      .fmt_i(fmt),
      .rm_i(rm_i),
      .sign_i(sign_q),
      .biased_exponent_i(biased_exponent_q),
      .significand_i(significand_q),
      .round_i(round_q),
      .sticky_i(sticky_q),
      .tiny_i(tiny_q),
      .result_o(rounded_result),
      .overflow_o(overflow),
      .underflow_o(underflow),
      .inexact_o(inexact)
  );

  always_ff @(posedge clk_i) begin
    if (round_i) begin
      if (special_q) begin
        result_o <= special_result_q;
        flags_o  <= '{nv: special_invalid_q, dz: special_divide_by_zero_q, default: 1'b0};
      end else begin
        result_o <= rounded_result;
        flags_o  <= '{nv: 1'b0, dz: 1'b0, of: overflow, uf: underflow, nx: inexact};
      end
    end
  end

endmodule

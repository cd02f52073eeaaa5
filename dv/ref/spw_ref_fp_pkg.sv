// Reference floating-point arithmetic

package spw_ref_fp_pkg;

  import spw_fp_pkg::*;

  // Exact significands are held in wide integers, value = sig * 2**exp
  localparam int unsigned WIDE_W = 256;
  typedef logic [WIDE_W-1:0] wide_t;

  // Rounding to odd, used only by vfncvt.rod.f.f.w
  localparam logic [2:0] RM_ROD = 3'b101;

  // Alignment headroom of the adder, above the largest product width
  localparam int ALIGN_TOP = 160;

  // BF16 takes the one code of the format enum that the lanes never use, so every routine below
  // can take it as a source or destination format
  localparam fp_fmt_e REF_FMT_BF16 = fp_fmt_e'(2'd0);

  // Functions carry no_inline_task because Verilator would otherwise copy every body into each
  // caller, and the generated C++ then takes minutes to compile.

  typedef enum logic [2:0] {
    KIND_ZERO,
    KIND_FINITE,
    KIND_INF,
    KIND_QNAN,
    KIND_SNAN
  } fp_kind_e;

  typedef struct packed {
    fp_kind_e kind;
    logic sign;
    int exp;
    wide_t sig;
  } fp_value_t;

  // Format geometry
  function automatic int exp_width(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    case (fmt)
      REF_FMT_BF16: return BF16_EXP_W;
      FMT_F16: return F16_EXP_W;
      FMT_F32: return F32_EXP_W;
      default: return F64_EXP_W;
    endcase
  endfunction

  function automatic int man_width(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    case (fmt)
      REF_FMT_BF16: return BF16_MAN_W;
      FMT_F16: return F16_MAN_W;
      FMT_F32: return F32_MAN_W;
      default: return F64_MAN_W;
    endcase
  endfunction

  function automatic int fmt_bits(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    return 1 + exp_width(fmt) + man_width(fmt);
  endfunction

  function automatic int exp_bias(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    return (1 << (exp_width(fmt) - 1)) - 1;
  endfunction

  function automatic logic [63:0] canonical_nan(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    case (fmt)
      REF_FMT_BF16: return 64'h7fc0;
      FMT_F16: return {48'h0, F16_QNAN};
      FMT_F32: return {32'h0, F32_QNAN};
      default: return F64_QNAN;
    endcase
  endfunction

  // Keep the low bits of a format
  function automatic logic [63:0] fmt_mask(input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    case (fmt)
      REF_FMT_BF16, FMT_F16: return 64'h0000_0000_0000_ffff;
      FMT_F32: return 64'h0000_0000_ffff_ffff;
      default: return '1;
    endcase
  endfunction

  // Check the NaN-boxing of a BF16 scalar, whose substitute is the BF16 canonical NaN
  function automatic logic [63:0] unbox_bf16(input logic [63:0] value);
    /*verilator no_inline_task*/
    return (&value[63:16]) ? {48'h0, value[15:0]} : canonical_nan(REF_FMT_BF16);
  endfunction

  function automatic logic [63:0] pack(input logic sign, input int biased_exp,
                                       input logic [63:0] man, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    logic [63:0] bits;
    int man_w;
    man_w = man_width(fmt);
    bits = (man & ((64'd1 << man_w) - 1)) | (64'(biased_exp) << man_w);
    bits[fmt_bits(fmt)-1] = sign;
    return bits;
  endfunction

  function automatic logic [63:0] infinity(input logic sign, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    return pack(sign, (1 << exp_width(fmt)) - 1, 64'd0, fmt);
  endfunction

  function automatic logic [63:0] largest_finite(input logic sign, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    return pack(sign, (1 << exp_width(fmt)) - 2, '1, fmt);
  endfunction

  function automatic logic [63:0] zero(input logic sign, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    return pack(sign, 0, 64'd0, fmt);
  endfunction

  // Split an encoding into kind, sign and exact value
  function automatic fp_value_t unpack(input logic [63:0] bits, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    fp_value_t value;
    int exp_w;
    int man_w;
    int biased;
    logic [63:0] man;
    exp_w = exp_width(fmt);
    man_w = man_width(fmt);
    man = bits & ((64'd1 << man_w) - 1);
    biased = int'((bits >> man_w) & ((64'd1 << exp_w) - 1));
    value.sign = bits[fmt_bits(fmt)-1];
    value.sig = '0;
    value.exp = 0;
    if (biased == (1 << exp_w) - 1) begin
      if (man == 0) value.kind = KIND_INF;
      else if (man[man_w-1]) value.kind = KIND_QNAN;
      else value.kind = KIND_SNAN;
    end else if (biased == 0) begin
      value.kind = (man == 0) ? KIND_ZERO : KIND_FINITE;
      value.sig  = wide_t'(man);
      value.exp  = 1 - exp_bias(fmt) - man_w;
    end else begin
      value.kind = KIND_FINITE;
      value.sig  = wide_t'(man) | (wide_t'(1) << man_w);
      value.exp  = biased - exp_bias(fmt) - man_w;
    end
    return value;
  endfunction

  function automatic bit is_nan(input fp_value_t value);
    /*verilator no_inline_task*/
    return value.kind inside {KIND_QNAN, KIND_SNAN};
  endfunction

  // Index of the highest set bit, -1 for zero
  function automatic int top_bit(input wide_t sig);
    /*verilator no_inline_task*/
    for (int i = WIDE_W - 1; i >= 0; i--) begin
      if (sig[i]) return i;
    end
    return -1;
  endfunction

  // Shift right to an integer and round it, reporting whether bits were lost
  function automatic wide_t shift_round(input wide_t sig, input int shift, input logic sign,
                                        input logic [2:0] rm, output bit inexact);
    /*verilator no_inline_task*/
    wide_t kept;
    bit guard;
    bit sticky;
    bit increment;
    if (shift <= 0) begin
      inexact = 0;
      return sig << (-shift);
    end
    if (shift > WIDE_W) begin
      kept   = '0;
      guard  = 0;
      sticky = (sig != 0);
    end else begin
      kept   = (shift == WIDE_W) ? '0 : sig >> shift;
      guard  = sig[shift-1];
      sticky = (shift == 1) ? 1'b0 : ((sig & ((wide_t'(1) << (shift - 1)) - 1)) != 0);
    end
    inexact = guard | sticky;
    case (rm)
      RM_RNE:  increment = guard && (sticky || kept[0]);
      RM_RTZ:  increment = 0;
      RM_RDN:  increment = sign && inexact;
      RM_RUP:  increment = !sign && inexact;
      RM_RMM:  increment = guard;
      default: increment = 0;
    endcase
    if (rm == RM_ROD && inexact) kept[0] = 1'b1;
    return kept + wide_t'(increment);
  endfunction

  // Round sig * 2**exp (sig nonzero) once into a format
  function automatic logic [63:0] round_pack(input logic sign, input int exp, input wide_t sig,
                                             input fp_fmt_e fmt, input logic [2:0] rm,
                                             inout fflags_t flags);
    /*verilator no_inline_task*/
    int man_w;
    int bias;
    int emin;
    int value_exp;
    int lsb_exp;
    int biased;
    wide_t man;
    wide_t unbounded;
    bit inexact;
    bit unbounded_inexact;
    bit tiny;
    bit overflow_to_inf;

    man_w = man_width(fmt);
    bias = exp_bias(fmt);
    emin = 1 - bias;
    value_exp = top_bit(sig) + exp;

    // Round at the precision of the format, or at the subnormal step
    lsb_exp = ((value_exp < emin) ? emin : value_exp) - man_w;
    man = shift_round(sig, lsb_exp - exp, sign, rm, inexact);
    if (man[man_w+1]) begin
      man = man >> 1;
      lsb_exp++;
    end

    // Detect tininess after rounding with an unbounded exponent
    tiny = 0;
    if (value_exp < emin) begin
      unbounded = shift_round(sig, value_exp - man_w - exp, sign, rm, unbounded_inexact);
      tiny = !(unbounded[man_w+1] && value_exp + 1 >= emin);
    end

    biased = man[man_w] ? lsb_exp + man_w + bias : 0;

    // Saturate on overflow by the direction of rounding
    if (biased >= (1 << exp_width(fmt)) - 1) begin
      flags.of = 1;
      flags.nx = 1;
      case (rm)
        RM_RNE, RM_RMM: overflow_to_inf = 1;
        RM_RDN: overflow_to_inf = sign;
        RM_RUP: overflow_to_inf = !sign;
        default: overflow_to_inf = 0;
      endcase
      return overflow_to_inf ? infinity(sign, fmt) : largest_finite(sign, fmt);
    end

    if (inexact) begin
      flags.nx = 1;
      if (tiny) flags.uf = 1;
    end
    return pack(sign, biased, man[63:0], fmt);
  endfunction

  // Shift an exact significand to a common exponent, jamming lost bits into the LSB
  function automatic wide_t align(input wide_t sig, input int shift);
    /*verilator no_inline_task*/
    wide_t kept;
    if (shift >= 0) return sig << shift;
    if (-shift >= WIDE_W) return wide_t'(sig != 0);
    kept = sig >> (-shift);
    if ((sig & ((wide_t'(1) << (-shift)) - 1)) != 0) kept[0] = 1'b1;
    return kept;
  endfunction

  // Add two finite values (either may be zero) with one rounding
  function automatic logic [63:0] add_finite(
      input logic sign_x, input int exp_x, input wide_t sig_x, input logic sign_y, input int exp_y,
      input wide_t sig_y, input fp_fmt_e fmt, input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    int top_x;
    int top_y;
    int base;
    wide_t x;
    wide_t y;
    wide_t sum;
    logic sign;

    if (sig_x == 0 && sig_y == 0) begin
      return zero((sign_x == sign_y) ? sign_x : (rm == RM_RDN), fmt);
    end
    if (sig_x == 0) return round_pack(sign_y, exp_y, sig_y, fmt, rm, flags);
    if (sig_y == 0) return round_pack(sign_x, exp_x, sig_x, fmt, rm, flags);

    // Align both terms below a common top bit
    top_x = exp_x + top_bit(sig_x);
    top_y = exp_y + top_bit(sig_y);
    base = ((top_x > top_y) ? top_x : top_y) - ALIGN_TOP;
    x = align(sig_x, exp_x - base);
    y = align(sig_y, exp_y - base);

    if (sign_x == sign_y) begin
      sum  = x + y;
      sign = sign_x;
    end else if (x >= y) begin
      sum  = x - y;
      sign = sign_x;
    end else begin
      sum  = y - x;
      sign = sign_y;
    end

    // Exact cancellation gives +0, or -0 when rounding down
    if (sum == 0) return zero(rm == RM_RDN, fmt);
    return round_pack(sign, base, sum, fmt, rm, flags);
  endfunction

  // a + b, or a - b, with a and b in their own formats and the result in dst_fmt
  function automatic logic [63:0] fp_add(
      input logic [63:0] a, input fp_fmt_e a_fmt, input logic [63:0] b, input fp_fmt_e b_fmt,
      input bit subtract, input fp_fmt_e dst_fmt, input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    x = unpack(a, a_fmt);
    y = unpack(b, b_fmt);
    y.sign = y.sign ^ subtract;

    if (is_nan(x) || is_nan(y)) begin
      if (x.kind == KIND_SNAN || y.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(dst_fmt);
    end
    if (x.kind == KIND_INF && y.kind == KIND_INF) begin
      if (x.sign != y.sign) begin
        flags.nv = 1;
        return canonical_nan(dst_fmt);
      end
      return infinity(x.sign, dst_fmt);
    end
    if (x.kind == KIND_INF) return infinity(x.sign, dst_fmt);
    if (y.kind == KIND_INF) return infinity(y.sign, dst_fmt);
    return add_finite(x.sign, x.exp, x.sig, y.sign, y.exp, y.sig, dst_fmt, rm, flags);
  endfunction

  // a * b with the operands in src_fmt and the result in dst_fmt
  function automatic logic [63:0] fp_mul(input logic [63:0] a, input logic [63:0] b,
                                         input fp_fmt_e src_fmt, input fp_fmt_e dst_fmt,
                                         input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    logic sign;
    x = unpack(a, src_fmt);
    y = unpack(b, src_fmt);
    sign = x.sign ^ y.sign;

    if (is_nan(x) || is_nan(y)) begin
      if (x.kind == KIND_SNAN || y.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(dst_fmt);
    end
    if (x.kind == KIND_INF || y.kind == KIND_INF) begin
      if (x.kind == KIND_ZERO || y.kind == KIND_ZERO) begin
        flags.nv = 1;
        return canonical_nan(dst_fmt);
      end
      return infinity(sign, dst_fmt);
    end
    if (x.kind == KIND_ZERO || y.kind == KIND_ZERO) return zero(sign, dst_fmt);
    return round_pack(sign, x.exp + y.exp, x.sig * y.sig, dst_fmt, rm, flags);
  endfunction

  // (+/-)(a * b) (+/-) c with one rounding, a and b in src_fmt, c and the result in dst_fmt
  function automatic logic [63:0] fp_fma(
      input logic [63:0] a, input logic [63:0] b, input logic [63:0] c, input fp_fmt_e src_fmt,
      input fp_fmt_e dst_fmt, input bit negate_product, input bit negate_addend,
      input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    fp_value_t z;
    logic product_sign;
    bit product_inf;
    bit product_zero;
    x = unpack(a, src_fmt);
    y = unpack(b, src_fmt);
    z = unpack(c, dst_fmt);
    product_sign = x.sign ^ y.sign ^ negate_product;
    z.sign = z.sign ^ negate_addend;

    // Signal invalid for inf * 0 even with a quiet NaN addend
    if (x.kind == KIND_SNAN || y.kind == KIND_SNAN || z.kind == KIND_SNAN) flags.nv = 1;
    if (is_nan(x) || is_nan(y)) return canonical_nan(dst_fmt);
    product_inf  = (x.kind == KIND_INF || y.kind == KIND_INF);
    product_zero = (x.kind == KIND_ZERO || y.kind == KIND_ZERO);
    if (product_inf && product_zero) begin
      flags.nv = 1;
      return canonical_nan(dst_fmt);
    end
    if (is_nan(z)) return canonical_nan(dst_fmt);

    if (product_inf) begin
      if (z.kind == KIND_INF && z.sign != product_sign) begin
        flags.nv = 1;
        return canonical_nan(dst_fmt);
      end
      return infinity(product_sign, dst_fmt);
    end
    if (z.kind == KIND_INF) return infinity(z.sign, dst_fmt);
    return add_finite(
        product_sign,
        x.exp + y.exp,
        product_zero ? '0 : x.sig * y.sig,
        z.sign,
        z.exp,
        z.sig,
        dst_fmt,
        rm,
        flags
    );
  endfunction

  // a / b
  function automatic logic [63:0] fp_div(input logic [63:0] a, input logic [63:0] b,
                                         input fp_fmt_e fmt, input logic [2:0] rm,
                                         inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    logic sign;
    wide_t quotient;
    wide_t remainder;
    localparam int Scale = 120;
    x = unpack(a, fmt);
    y = unpack(b, fmt);
    sign = x.sign ^ y.sign;

    if (is_nan(x) || is_nan(y)) begin
      if (x.kind == KIND_SNAN || y.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(fmt);
    end
    if ((x.kind == KIND_INF && y.kind == KIND_INF) ||
        (x.kind == KIND_ZERO && y.kind == KIND_ZERO)) begin
      flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_INF) return infinity(sign, fmt);
    if (y.kind == KIND_INF || x.kind == KIND_ZERO) return zero(sign, fmt);
    if (y.kind == KIND_ZERO) begin
      flags.dz = 1;
      return infinity(sign, fmt);
    end

    // Keep enough quotient bits and fold the remainder into a sticky bit
    quotient  = (x.sig << Scale) / y.sig;
    remainder = (x.sig << Scale) - quotient * y.sig;
    quotient  = (quotient << 1) | wide_t'(remainder != 0);
    return round_pack(sign, x.exp - y.exp - Scale - 1, quotient, fmt, rm, flags);
  endfunction

  // Integer square root of a wide value, with an exactness indication
  function automatic wide_t wide_sqrt(input wide_t value, output bit exact);
    /*verilator no_inline_task*/
    wide_t root;
    wide_t trial;
    root = '0;
    for (int i = WIDE_W / 2 - 1; i >= 0; i--) begin
      trial = root | (wide_t'(1) << i);
      if (trial * trial <= value) root = trial;
    end
    exact = (root * root == value);
    return root;
  endfunction

  function automatic logic [63:0] fp_sqrt(input logic [63:0] a, input fp_fmt_e fmt,
                                          input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    wide_t root;
    wide_t radicand;
    int exp;
    bit exact;
    localparam int Scale = 120;
    x = unpack(a, fmt);

    if (is_nan(x)) begin
      if (x.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_ZERO) return a & fmt_mask(fmt);
    if (x.sign) begin
      flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_INF) return infinity(0, fmt);

    // Make the exponent even, then take the root with spare bits
    radicand = x.sig;
    exp = x.exp;
    if (exp % 2 != 0) begin
      radicand = radicand << 1;
      exp = exp - 1;
    end
    root = wide_sqrt(radicand << Scale, exact);
    root = (root << 1) | wide_t'(!exact);
    return round_pack(0, exp / 2 - Scale / 2 - 1, root, fmt, rm, flags);
  endfunction

  // Convert between formats, widening exactly or narrowing with one rounding
  function automatic logic [63:0] fp_convert(input logic [63:0] a, input fp_fmt_e src_fmt,
                                             input fp_fmt_e dst_fmt, input logic [2:0] rm,
                                             inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    x = unpack(a, src_fmt);
    if (is_nan(x)) begin
      if (x.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(dst_fmt);
    end
    if (x.kind == KIND_INF) return infinity(x.sign, dst_fmt);
    if (x.kind == KIND_ZERO) return zero(x.sign, dst_fmt);
    return round_pack(x.sign, x.exp, x.sig, dst_fmt, rm, flags);
  endfunction

  // Convert an integer of width bits to a format
  function automatic logic [63:0] int_to_fp(input logic [63:0] value, input int width,
                                            input bit is_signed, input fp_fmt_e fmt,
                                            input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    logic [63:0] magnitude;
    logic sign;

    // Extend to 64 bits, then take the magnitude
    if (width < 64) begin
      value = value & ((64'd1 << width) - 1);
      if (is_signed && value[width-1]) value = value | ~((64'd1 << width) - 1);
    end
    sign = is_signed && value[63];
    magnitude = sign ? -value : value;
    if (magnitude == 0) return zero(0, fmt);
    return round_pack(sign, 0, wide_t'(magnitude), fmt, rm, flags);
  endfunction

  // Convert to an integer of width bits, saturating with NV on overflow and NaN
  function automatic logic [63:0] fp_to_int(input logic [63:0] a, input fp_fmt_e fmt,
                                            input int width, input bit is_signed,
                                            input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    wide_t magnitude;
    wide_t limit;
    logic [63:0] max_value;
    logic [63:0] min_value;
    logic [63:0] result;
    bit inexact;
    x = unpack(a, fmt);
    if (is_signed) begin
      max_value = (64'd1 << (width - 1)) - 1;
      min_value = -(64'd1 << (width - 1));
    end else begin
      max_value = (width == 64) ? '1 : (64'd1 << width) - 1;
      min_value = '0;
    end
    if (width < 64) min_value = min_value & ((64'd1 << width) - 1);

    if (is_nan(x) || (x.kind == KIND_INF && !x.sign)) begin
      flags.nv = 1;
      return max_value;
    end
    if (x.kind == KIND_INF) begin
      flags.nv = 1;
      return min_value;
    end
    if (x.kind == KIND_ZERO) return '0;

    // Round to an integer, then range-check the magnitude
    if (x.exp > 64) begin
      flags.nv = 1;
      return x.sign ? min_value : max_value;
    end
    magnitude = shift_round(x.sig, -x.exp, x.sign, rm, inexact);
    if (!x.sign) limit = wide_t'(max_value);
    else if (is_signed) limit = wide_t'(1) << (width - 1);
    else limit = '0;
    if (magnitude > limit) begin
      flags.nv = 1;
      return x.sign ? min_value : max_value;
    end
    if (inexact) flags.nx = 1;
    result = x.sign ? -magnitude[63:0] : magnitude[63:0];
    if (width < 64) result = result & ((64'd1 << width) - 1);
    return result;
  endfunction

  // Estimate tables, indexed by the leading significand bits (and the exponent LSB for vfrsqrt7)
  localparam logic [6:0] REC7_TABLE[128] = '{
      7'd127,
      7'd125,
      7'd123,
      7'd121,
      7'd119,
      7'd117,
      7'd116,
      7'd114,
      7'd112,
      7'd110,
      7'd109,
      7'd107,
      7'd105,
      7'd104,
      7'd102,
      7'd100,
      7'd99,
      7'd97,
      7'd96,
      7'd94,
      7'd93,
      7'd91,
      7'd90,
      7'd88,
      7'd87,
      7'd85,
      7'd84,
      7'd83,
      7'd81,
      7'd80,
      7'd79,
      7'd77,
      7'd76,
      7'd75,
      7'd74,
      7'd72,
      7'd71,
      7'd70,
      7'd69,
      7'd68,
      7'd66,
      7'd65,
      7'd64,
      7'd63,
      7'd62,
      7'd61,
      7'd60,
      7'd59,
      7'd58,
      7'd57,
      7'd56,
      7'd55,
      7'd54,
      7'd53,
      7'd52,
      7'd51,
      7'd50,
      7'd49,
      7'd48,
      7'd47,
      7'd46,
      7'd45,
      7'd44,
      7'd43,
      7'd42,
      7'd41,
      7'd40,
      7'd40,
      7'd39,
      7'd38,
      7'd37,
      7'd36,
      7'd35,
      7'd35,
      7'd34,
      7'd33,
      7'd32,
      7'd31,
      7'd31,
      7'd30,
      7'd29,
      7'd28,
      7'd28,
      7'd27,
      7'd26,
      7'd25,
      7'd25,
      7'd24,
      7'd23,
      7'd23,
      7'd22,
      7'd21,
      7'd21,
      7'd20,
      7'd19,
      7'd19,
      7'd18,
      7'd17,
      7'd17,
      7'd16,
      7'd15,
      7'd15,
      7'd14,
      7'd14,
      7'd13,
      7'd12,
      7'd12,
      7'd11,
      7'd11,
      7'd10,
      7'd9,
      7'd9,
      7'd8,
      7'd8,
      7'd7,
      7'd7,
      7'd6,
      7'd5,
      7'd5,
      7'd4,
      7'd4,
      7'd3,
      7'd3,
      7'd2,
      7'd2,
      7'd1,
      7'd1,
      7'd0
  };

  localparam logic [6:0] RSQRT7_TABLE[128] = '{
      7'd52,
      7'd51,
      7'd50,
      7'd48,
      7'd47,
      7'd46,
      7'd44,
      7'd43,
      7'd42,
      7'd41,
      7'd40,
      7'd39,
      7'd38,
      7'd36,
      7'd35,
      7'd34,
      7'd33,
      7'd32,
      7'd31,
      7'd30,
      7'd30,
      7'd29,
      7'd28,
      7'd27,
      7'd26,
      7'd25,
      7'd24,
      7'd23,
      7'd23,
      7'd22,
      7'd21,
      7'd20,
      7'd19,
      7'd19,
      7'd18,
      7'd17,
      7'd16,
      7'd16,
      7'd15,
      7'd14,
      7'd14,
      7'd13,
      7'd12,
      7'd12,
      7'd11,
      7'd10,
      7'd10,
      7'd9,
      7'd9,
      7'd8,
      7'd7,
      7'd7,
      7'd6,
      7'd6,
      7'd5,
      7'd4,
      7'd4,
      7'd3,
      7'd3,
      7'd2,
      7'd2,
      7'd1,
      7'd1,
      7'd0,
      7'd127,
      7'd125,
      7'd123,
      7'd121,
      7'd119,
      7'd118,
      7'd116,
      7'd114,
      7'd113,
      7'd111,
      7'd109,
      7'd108,
      7'd106,
      7'd105,
      7'd103,
      7'd102,
      7'd100,
      7'd99,
      7'd97,
      7'd96,
      7'd95,
      7'd93,
      7'd92,
      7'd91,
      7'd90,
      7'd88,
      7'd87,
      7'd86,
      7'd85,
      7'd84,
      7'd83,
      7'd82,
      7'd80,
      7'd79,
      7'd78,
      7'd77,
      7'd76,
      7'd75,
      7'd74,
      7'd73,
      7'd72,
      7'd71,
      7'd70,
      7'd70,
      7'd69,
      7'd68,
      7'd67,
      7'd66,
      7'd65,
      7'd64,
      7'd63,
      7'd63,
      7'd62,
      7'd61,
      7'd60,
      7'd59,
      7'd59,
      7'd58,
      7'd57,
      7'd56,
      7'd56,
      7'd55,
      7'd54,
      7'd53
  };

  // Normalize a nonzero finite encoding to a biased exponent (at most 0 for subnormals) and fraction
  function automatic void normalize(input logic [63:0] bits, input fp_fmt_e fmt,
                                    output int norm_exp, output logic [63:0] norm_frac);
    /*verilator no_inline_task*/
    int man_w;
    int exp_field;
    logic [63:0] frac;
    int leading;
    man_w = man_width(fmt);
    frac = bits & ((64'd1 << man_w) - 1);
    exp_field = int'((bits >> man_w) & ((64'd1 << exp_width(fmt)) - 1));
    if (exp_field != 0) begin
      norm_exp  = exp_field;
      norm_frac = frac;
      return;
    end
    leading = 0;
    while (!frac[man_w-1-leading]) leading++;
    norm_exp  = -leading;
    norm_frac = (frac << (leading + 1)) & ((64'd1 << man_w) - 1);
  endfunction

  // Reciprocal square-root estimate to 7 bits
  function automatic logic [63:0] fp_rsqrt7(input logic [63:0] a, input fp_fmt_e fmt,
                                            inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    int man_w;
    int norm_exp;
    int out_exp;
    logic [63:0] norm_frac;
    logic [6:0] index;
    x = unpack(a, fmt);
    man_w = man_width(fmt);
    if (is_nan(x)) begin
      if (x.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_ZERO) begin
      flags.dz = 1;
      return infinity(x.sign, fmt);
    end
    if (x.sign) begin
      flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_INF) return zero(0, fmt);

    normalize(a, fmt, norm_exp, norm_frac);
    index   = {norm_exp[0], 6'(norm_frac >> (man_w - 6))};
    out_exp = (3 * exp_bias(fmt) - 1 - norm_exp) / 2;
    return pack(0, out_exp, 64'(RSQRT7_TABLE[index]) << (man_w - 7), fmt);
  endfunction

  // Reciprocal estimate to 7 bits, which overflows for the smallest subnormals
  function automatic logic [63:0] fp_rec7(input logic [63:0] a, input fp_fmt_e fmt,
                                          input logic [2:0] rm, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    int man_w;
    int norm_exp;
    int out_exp;
    logic [63:0] norm_frac;
    logic [63:0] out_frac;
    bit to_infinity;
    x = unpack(a, fmt);
    man_w = man_width(fmt);
    if (is_nan(x)) begin
      if (x.kind == KIND_SNAN) flags.nv = 1;
      return canonical_nan(fmt);
    end
    if (x.kind == KIND_ZERO) begin
      flags.dz = 1;
      return infinity(x.sign, fmt);
    end
    if (x.kind == KIND_INF) return zero(x.sign, fmt);

    normalize(a, fmt, norm_exp, norm_frac);
    out_exp = 2 * exp_bias(fmt) - 1 - norm_exp;
    if (out_exp > 2 * exp_bias(fmt)) begin
      flags.of = 1;
      flags.nx = 1;
      case (rm)
        RM_RNE, RM_RMM: to_infinity = 1;
        RM_RDN: to_infinity = x.sign;
        RM_RUP: to_infinity = !x.sign;
        default: to_infinity = 0;
      endcase
      return to_infinity ? infinity(x.sign, fmt) : largest_finite(x.sign, fmt);
    end
    out_frac = 64'(REC7_TABLE[7'(norm_frac>>(man_w-7))]) << (man_w - 7);

    // Outputs below the normal range are denormalized
    if (out_exp <= 0) begin
      out_frac = (out_frac | (64'd1 << man_w)) >> (1 - out_exp);
      out_exp  = 0;
    end
    return pack(x.sign, out_exp, out_frac, fmt);
  endfunction

  // Total order key, in which -0 sorts below +0
  function automatic logic [64:0] order_key(input logic [63:0] bits, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    logic [63:0] magnitude;
    magnitude = bits & fmt_mask(fmt);
    magnitude[fmt_bits(fmt)-1] = 1'b0;
    return bits[fmt_bits(
        fmt
    )-1] ? 65'(64'h8000_0000_0000_0000) - 65'(magnitude) - 65'd1 :
        65'(64'h8000_0000_0000_0000) + 65'(magnitude);
  endfunction

  // minimumNumber and maximumNumber
  function automatic logic [63:0] fp_minmax(input logic [63:0] a, input logic [63:0] b,
                                            input fp_fmt_e fmt, input bit is_max,
                                            inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    bit a_less;
    x = unpack(a, fmt);
    y = unpack(b, fmt);
    if (x.kind == KIND_SNAN || y.kind == KIND_SNAN) flags.nv = 1;
    if (is_nan(x) && is_nan(y)) return canonical_nan(fmt);
    if (is_nan(x)) return b & fmt_mask(fmt);
    if (is_nan(y)) return a & fmt_mask(fmt);
    a_less = order_key(a, fmt) < order_key(b, fmt);
    return ((a_less ^ is_max) ? a : b) & fmt_mask(fmt);
  endfunction

  typedef enum logic [1:0] {
    CMP_EQ,
    CMP_LT,
    CMP_LE
  } fp_cmp_e;

  // Quiet equality, signaling orderings
  function automatic bit fp_compare(input logic [63:0] a, input logic [63:0] b, input fp_fmt_e fmt,
                                    input fp_cmp_e cmp, inout fflags_t flags);
    /*verilator no_inline_task*/
    fp_value_t x;
    fp_value_t y;
    logic [64:0] key_a;
    logic [64:0] key_b;
    x = unpack(a, fmt);
    y = unpack(b, fmt);
    if (is_nan(x) || is_nan(y)) begin
      if (cmp != CMP_EQ || x.kind == KIND_SNAN || y.kind == KIND_SNAN) flags.nv = 1;
      return 0;
    end

    // Fold -0 onto +0 before comparing
    key_a = (x.kind == KIND_ZERO) ? order_key('0, fmt) : order_key(a, fmt);
    key_b = (y.kind == KIND_ZERO) ? order_key('0, fmt) : order_key(b, fmt);
    case (cmp)
      CMP_EQ:  return key_a == key_b;
      CMP_LT:  return key_a < key_b;
      default: return key_a <= key_b;
    endcase
  endfunction

  function automatic logic [9:0] fp_class(input logic [63:0] a, input fp_fmt_e fmt);
    /*verilator no_inline_task*/
    fp_value_t x;
    logic [9:0] mask;
    bit subnormal;
    x = unpack(a, fmt);
    mask = '0;
    subnormal = (x.kind == KIND_FINITE) && (x.sig[man_width(fmt)] == 1'b0);
    case (x.kind)
      KIND_ZERO: mask[x.sign?CLASS_NEG_ZERO : CLASS_POS_ZERO] = 1'b1;
      KIND_INF:  mask[x.sign?CLASS_NEG_INF : CLASS_POS_INF] = 1'b1;
      KIND_QNAN: mask[CLASS_QNAN] = 1'b1;
      KIND_SNAN: mask[CLASS_SNAN] = 1'b1;
      default: begin
        if (subnormal) mask[x.sign?CLASS_NEG_SUB : CLASS_POS_SUB] = 1'b1;
        else mask[x.sign?CLASS_NEG_NORM : CLASS_POS_NORM] = 1'b1;
      end
    endcase
    return mask;
  endfunction

  typedef enum logic [1:0] {
    SGNJ_COPY,
    SGNJ_NEGATE,
    SGNJ_XOR
  } fp_sgnj_e;

  // Magnitude of a with a sign from b
  function automatic logic [63:0] fp_sgnj(input logic [63:0] a, input logic [63:0] b,
                                          input fp_fmt_e fmt, input fp_sgnj_e kind);
    /*verilator no_inline_task*/
    logic [63:0] result;
    int sign_bit;
    sign_bit = fmt_bits(fmt) - 1;
    result   = a & fmt_mask(fmt);
    case (kind)
      SGNJ_COPY: result[sign_bit] = b[sign_bit];
      SGNJ_NEGATE: result[sign_bit] = !b[sign_bit];
      default: result[sign_bit] = a[sign_bit] ^ b[sign_bit];
    endcase
    return result;
  endfunction

endpackage

// Lane testbench reference model

package spw_lane_tb_pkg;

  import spw_pkg::*;
  import spw_if_pkg::*;

  typedef logic [63:0] word_t;
  typedef logic [127:0] wide_t;

  // Result of one micro-op in one lane: new bits and where they land
  typedef struct packed {
    word_t data;
    word_t enable;
  } effect_t;

  function automatic word_t width_mask(input int unsigned width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
  endfunction

  function automatic word_t get_elem(input word_t word, input int unsigned width,
                                     input int unsigned index);
    return (word >> (index * width)) & width_mask(width);
  endfunction

  function automatic wide_t sign_ext(input word_t value, input int unsigned width);
    /* verilator no_inline_task */
    wide_t result;
    result = wide_t'(value) & wide_t'(width_mask(width));
    if (value[width-1]) begin
      result |= ~((wide_t'(1) << width) - wide_t'(1));
    end
    return result;
  endfunction

  function automatic bit is_mask_logic(input int_op_e op);
    return (op >= INT_MAND) && (op <= INT_MXNOR);
  endfunction

  function automatic bit is_compare(input int_op_e op);
    return ((op >= INT_MSEQ) && (op <= INT_MSGT)) || (op == INT_MADC) || (op == INT_MSBC);
  endfunction

  function automatic bit is_fixed_point(input int_op_e op);
    return (op >= INT_SADDU) && (op <= INT_NCLIP);
  endfunction

  function automatic bit is_narrow_f16_int8(input uop_t uop);
    return uop.narrow && (uop.sew == EW8) && (uop.op >= uop_code_t'(FPU_CVT_XU_F))
        && (uop.op <= uop_code_t'(FPU_CVT_RTZ_X_F));
  endfunction

  function automatic bit is_unary_bit_op(input int_op_e op);
    return (op >= INT_BREV) && (op <= INT_CPOP);
  endfunction

  function automatic bit uses_v0_data(input int_op_e op);
    return (op == INT_ADC) || (op == INT_SBC) || (op == INT_MADC) || (op == INT_MSBC)
        || (op == INT_MERGE);
  endfunction

  // Element-wise integer semantics, a is vs2 and b is vs1 or the scalar
  function automatic word_t alu(input int_op_e op, input int unsigned width, input word_t a,
                                input word_t b, input bit carry, input int unsigned index);
    /* verilator no_inline_task */
    wide_t ua;
    wide_t ub;
    wide_t sa;
    wide_t sb;
    wide_t r;
    int unsigned amount;
    ua = wide_t'(a) & wide_t'(width_mask(width));
    ub = wide_t'(b) & wide_t'(width_mask(width));
    sa = sign_ext(a, width);
    sb = sign_ext(b, width);
    amount = int'(b & (word_t'(width) - 64'd1));
    unique case (op)
      INT_ADD: r = ua + ub;
      INT_SUB: r = ua - ub;
      INT_RSUB: r = ub - ua;
      INT_ADC: r = ua + ub + wide_t'(carry);
      INT_SBC: r = ua - ub - wide_t'(carry);
      INT_MADC: r = wide_t'(((ua + ub + wide_t'(carry)) >> width) != 0);
      INT_MSBC: r = wide_t'(ua < (ub + wide_t'(carry)));
      INT_AND: r = ua & ub;
      INT_OR: r = ua | ub;
      INT_XOR: r = ua ^ ub;
      INT_SLL: r = ua << amount;
      INT_SRL: r = ua >> amount;
      INT_SRA: r = wide_t'($signed(sa) >>> amount);
      INT_MSEQ: r = wide_t'(ua == ub);
      INT_MSNE: r = wide_t'(ua != ub);
      INT_MSLTU: r = wide_t'(ua < ub);
      INT_MSLT: r = wide_t'($signed(sa) < $signed(sb));
      INT_MSLEU: r = wide_t'(ua <= ub);
      INT_MSLE: r = wide_t'($signed(sa) <= $signed(sb));
      INT_MSGTU: r = wide_t'(ua > ub);
      INT_MSGT: r = wide_t'($signed(sa) > $signed(sb));
      INT_MINU: r = (ua < ub) ? ua : ub;
      INT_MIN: r = ($signed(sa) < $signed(sb)) ? ua : ub;
      INT_MAXU: r = (ua > ub) ? ua : ub;
      INT_MAX: r = ($signed(sa) > $signed(sb)) ? ua : ub;
      INT_MERGE: r = carry ? ub : ua;
      INT_MV: r = ub;
      INT_VID: r = wide_t'(index);
      default: r = '0;
    endcase
    return word_t'(r) & width_mask(width);
  endfunction

  // Zvbb element operations at SEW, a is vs2 and b is vs1, the scalar or the immediate
  function automatic word_t bit_manip(input int_op_e op, input int unsigned width, input word_t a,
                                      input word_t b);
    /* verilator no_inline_task */
    word_t ua;
    word_t r;
    int unsigned amount;
    bit found;
    ua = a & width_mask(width);
    amount = int'(b & (word_t'(width) - 64'd1));
    r = '0;
    found = 1'b0;
    unique case (op)
      INT_ANDN:  r = ua & ~b;
      INT_BREV:  for (int unsigned i = 0; i < width; i++) r[i] = ua[width-1-i];
      INT_BREV8: for (int unsigned i = 0; i < width; i++) r[i] = ua[(i&~32'd7)+7-(i&7)];
      INT_REV8:  for (int unsigned i = 0; i < width; i++) r[i] = ua[(width-8-(i&~32'd7))+(i&7)];
      INT_CLZ: begin
        r = word_t'(width);
        for (int unsigned i = 0; i < width; i++) begin
          if (!found && ua[width-1-i]) begin
            r = word_t'(i);
            found = 1'b1;
          end
        end
      end
      INT_CTZ: begin
        r = word_t'(width);
        for (int unsigned i = 0; i < width; i++) begin
          if (!found && ua[i]) begin
            r = word_t'(i);
            found = 1'b1;
          end
        end
      end
      INT_CPOP:  for (int unsigned i = 0; i < width; i++) r += word_t'(ua[i]);
      INT_ROL:   for (int unsigned i = 0; i < width; i++) r[(i+amount)%width] = ua[i];
      INT_ROR:   for (int unsigned i = 0; i < width; i++) r[i] = ua[(i+amount)%width];
      default:   r = '0;
    endcase
    return r & width_mask(width);
  endfunction

  // Carry-less product of two 64-bit elements, low or high half
  function automatic word_t carry_less(input int_op_e op, input word_t a, input word_t b);
    /* verilator no_inline_task */
    wide_t product;
    product = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (a[i]) product = product ^ (wide_t'(b) << i);
    end
    return (op == INT_CLMULH) ? product[127:64] : product[63:0];
  endfunction

  // Multiply, multiply-add and divide at SEW, a is vs2, b is vs1 or the scalar, c is the old vd
  function automatic word_t mul_div(input int_op_e op, input int unsigned width, input word_t a,
                                    input word_t b, input word_t c);
    /* verilator no_inline_task */
    wide_t ua;
    wide_t ub;
    wide_t uc;
    wide_t sa;
    wide_t sb;
    wide_t r;
    ua = wide_t'(a) & wide_t'(width_mask(width));
    ub = wide_t'(b) & wide_t'(width_mask(width));
    uc = wide_t'(c) & wide_t'(width_mask(width));
    sa = sign_ext(a, width);
    sb = sign_ext(b, width);
    unique case (op)
      INT_MUL: r = ua * ub;
      INT_MULH: r = (sa * sb) >> width;
      INT_MULHU: r = (ua * ub) >> width;
      INT_MULHSU: r = (sa * ub) >> width;
      INT_MACC: r = uc + ua * ub;
      INT_NMSAC: r = uc - ua * ub;
      INT_MADD: r = ub * uc + ua;
      INT_NMSUB: r = ua - ub * uc;
      INT_DIVU: r = (ub == 0) ? '1 : ua / ub;
      INT_DIV: r = (ub == 0) ? '1 : wide_t'($signed(sa) / $signed(sb));
      INT_REMU: r = (ub == 0) ? ua : ua % ub;
      INT_REM: r = (ub == 0) ? ua : wide_t'($signed(sa) % $signed(sb));
      default: r = '0;
    endcase
    return word_t'(r) & width_mask(width);
  endfunction

  // Widening multiply and multiply-add, sources at SEW and c at 2 * SEW
  function automatic word_t widen_mul(input int_op_e op, input int unsigned width, input word_t a,
                                      input word_t b, input word_t c);
    /* verilator no_inline_task */
    wide_t ua;
    wide_t ub;
    wide_t sa;
    wide_t sb;
    wide_t r;
    ua = wide_t'(a) & wide_t'(width_mask(width));
    ub = wide_t'(b) & wide_t'(width_mask(width));
    sa = sign_ext(a, width);
    sb = sign_ext(b, width);
    unique case (op)
      INT_WMUL: r = sa * sb;
      INT_WMULU: r = ua * ub;
      INT_WMULSU: r = sa * ub;
      INT_WMACC: r = wide_t'(c) + sa * sb;
      INT_WMACCU: r = wide_t'(c) + ua * ub;
      INT_WMACCSU: r = wide_t'(c) + ua * sb;
      default: r = wide_t'(c) + sa * ub;
    endcase
    return word_t'(r) & width_mask(2 * width);
  endfunction

  // Enables of a micro-op whose result the model does not compute
  function automatic effect_t exec_enables(input int unsigned lane, input uop_t uop,
                                           input word_t regs[NUM_WORDS]);
    /* verilator no_inline_task */
    effect_t effect;
    int unsigned dest_w;
    wide_t v0;
    dest_w = uop.wide_dst ? 16 << uop.sew : 8 << uop.sew;
    v0 = {regs[1], regs[0]};
    effect = '0;
    for (int unsigned k = 0; k < 64 / dest_w; k++) begin
      int unsigned index;
      index = uop.eg * (256 / dest_w) + 4 * k + lane;
      if (index >= uop.vstart && index < uop.vl && (!uop.masked || v0[index/4])) begin
        effect.enable |= width_mask(dest_w) << (k * dest_w);
      end
    end
    return effect;
  endfunction

  // FP16 to an 8-bit integer, rounded in mode rm, with its flags
  function automatic word_t f16_to_int8(input word_t x, input bit is_signed, input int unsigned rm,
                                        output logic [4:0] flags);
    /* verilator no_inline_task */
    int unsigned exponent;
    int unsigned mantissa;
    real value;
    real floor_value;
    real fraction;
    real rounded;
    longint whole;
    longint low;
    longint high;
    exponent = int'((x >> 10) & 64'h1f);
    mantissa = int'(x & 64'h3ff);
    low = is_signed ? -128 : 0;
    high = is_signed ? 127 : 255;
    flags = '0;

    // Saturate NaN and infinity with the invalid flag
    if (exponent == 31) begin
      flags[4] = 1'b1;
      if (mantissa != 0 || !x[15]) return word_t'(high) & 64'hff;
      return word_t'(low) & 64'hff;
    end
    value = real'((exponent == 0) ? mantissa : 1024 + mantissa);
    for (int e = (exponent == 0) ? 1 : int'(exponent); e < 25; e++) value = value * 0.5;
    if (x[15]) value = -value;

    // Round to an integer
    floor_value = $floor(value);
    fraction = value - floor_value;
    unique case (rm)
      1: rounded = (value >= 0.0) ? floor_value : $ceil(value);
      2: rounded = floor_value;
      3: rounded = $ceil(value);
      4: begin
        if (fraction > 0.5 || (fraction == 0.5 && value >= 0.0)) rounded = floor_value + 1.0;
        else rounded = floor_value;
      end
      default: begin
        if (fraction > 0.5) rounded = floor_value + 1.0;
        else if (fraction < 0.5) rounded = floor_value;
        else if ((longint'(floor_value) % 2) != 0) rounded = floor_value + 1.0;
        else rounded = floor_value;
      end
    endcase
    whole = longint'(rounded);
    if (whole > high || whole < low) begin
      flags[4] = 1'b1;
      return word_t'((whole > high) ? high : low) & 64'hff;
    end
    if (rounded != value) flags[0] = 1'b1;
    return word_t'(whole) & 64'hff;
  endfunction

  // Narrowing conversion of FP16 pairs to 8-bit integers, the flags ORed over active elements
  function automatic effect_t exec_narrow_f16_int8(input int unsigned lane, input uop_t uop,
                                                   input word_t regs[NUM_WORDS],
                                                   output logic [4:0] flags);
    /* verilator no_inline_task */
    effect_t effect;
    wide_t v0;
    bit is_signed;
    int unsigned rm;
    v0 = {regs[1], regs[0]};
    is_signed = (uop.op == uop_code_t'(FPU_CVT_X_F)) || (uop.op == uop_code_t'(FPU_CVT_RTZ_X_F));
    rm = ((uop.op == uop_code_t'(FPU_CVT_RTZ_X_F)) || (uop.op == uop_code_t'(FPU_CVT_RTZ_XU_F)))
        ? 1 : int'(uop.frm);
    effect = '0;
    flags = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      int unsigned index;
      word_t a;
      word_t r;
      logic [4:0] element_flags;
      index = uop.eg * 32 + 4 * k + lane;
      a = (k < 4) ? get_elem(regs[uop.vs2_word], 16, k) : get_elem(regs[uop.vs2_word+1], 16, k - 4);
      r = f16_to_int8(a, is_signed, rm, element_flags);
      if (index >= uop.vstart && index < uop.vl && (!uop.masked || v0[index/4])) begin
        effect.data |= r << (8 * k);
        effect.enable |= 64'hff << (8 * k);
        flags |= element_flags;
      end
    end
    return effect;
  endfunction

  // Execute one integer micro-op of one lane on the register words
  function automatic effect_t exec_int(input int unsigned lane, input uop_t uop,
                                       input word_t regs[NUM_WORDS]);
    /* verilator no_inline_task */
    effect_t effect;
    int_op_e op;
    int unsigned sew;
    int unsigned dest_w;
    int unsigned slots;
    wide_t v0;
    op = int_op_e'(uop.op);
    sew = 8 << uop.sew;
    v0 = {regs[1], regs[0]};
    effect = '0;

    // Mask logicals work on the mask layout bit by bit
    if (is_mask_logic(op)) begin
      for (int unsigned b = 0; b < 64; b++) begin
        int unsigned index;
        bit x;
        bit y;
        bit r;
        index = 4 * (64 * uop.eg + b) + lane;
        x = regs[uop.vs2_word][b];
        y = regs[uop.vs1_word][b];
        unique case (op)
          INT_MAND:  r = x & y;
          INT_MNAND: r = !(x & y);
          INT_MANDN: r = x & !y;
          INT_MXOR:  r = x ^ y;
          INT_MOR:   r = x | y;
          INT_MNOR:  r = !(x | y);
          INT_MORN:  r = x | !y;
          default:   r = !(x ^ y);
        endcase
        if (index >= uop.vstart && index < uop.vl) begin
          effect.data[b]   = r;
          effect.enable[b] = 1'b1;
        end
      end
      return effect;
    end

    dest_w = uop.wide_dst ? 2 * sew : sew;
    slots  = 64 / dest_w;
    for (int unsigned k = 0; k < slots; k++) begin
      int unsigned index;
      bit body;
      bit mask_bit;
      bit active;
      word_t a;
      word_t b;
      word_t r;
      index = uop.eg * (256 / dest_w) + 4 * k + lane;
      body = (index >= uop.vstart) && (index < uop.vl);
      mask_bit = v0[index/4];
      active = body && (!uop.masked || uses_v0_data(op) || mask_bit);

      // Fetch vs1 or the scalar at SEW
      if (uop.scalar_op) begin
        b = uop.scalar & width_mask(sew);
      end else if (uop.wide_dst) begin
        b = get_elem(regs[uop.vs1_word], sew, uop.src_part[0] * (32 / sew) + k);
      end else begin
        b = get_elem(regs[uop.vs1_word], sew, k);
      end

      // Fetch vs2 at its own width
      if (uop.narrow) begin
        int unsigned half;
        half = 32 / sew;
        a = (k < half) ? get_elem(regs[uop.vs2_word], 2 * sew, k) :
            get_elem(regs[uop.vs2_word+1], 2 * sew, k - half);
      end else if (uop.wide_dst && uop.wide_vs2) begin
        a = get_elem(regs[uop.vs2_word], 2 * sew, k);
      end else if (uop.wide_dst) begin
        a = get_elem(regs[uop.vs2_word], sew, uop.src_part[0] * (32 / sew) + k);
      end else if (op == INT_ZEXT || op == INT_SEXT) begin
        a = get_elem(regs[uop.vs2_word], sew >> uop.ext_ratio, uop.src_part * (64 / sew) + k);
      end else begin
        a = get_elem(regs[uop.vs2_word], sew, k);
      end

      unique case (op)
        INT_MUL, INT_MULH, INT_MULHU, INT_MULHSU, INT_MACC, INT_NMSAC, INT_MADD, INT_NMSUB,
        INT_DIVU, INT_DIV, INT_REMU, INT_REM:
        r = mul_div(op, sew, a, b, get_elem(regs[uop.vd_word], sew, k));
        INT_WMUL, INT_WMULU, INT_WMULSU, INT_WMACC, INT_WMACCU, INT_WMACCSU, INT_WMACCUS:
        r = widen_mul(op, sew, a, b, get_elem(regs[uop.vd_word], 2 * sew, k));
        INT_WADDU, INT_WADD, INT_WSUBU, INT_WSUB: begin
          wide_t wa;
          wide_t wb;
          bit signed_op;
          signed_op = (op == INT_WADD) || (op == INT_WSUB);
          wa = uop.wide_vs2 ? wide_t'(a) : (signed_op ? sign_ext(a, sew) : wide_t'(a));
          wb = signed_op ? sign_ext(b, sew) : wide_t'(b);
          r = word_t'((op == INT_WADDU || op == INT_WADD) ? wa + wb : wa - wb) &
              width_mask(2 * sew);
        end
        INT_WSLL: r = word_t'(wide_t'(a) << (b & word_t'(2 * sew - 1))) & width_mask(2 * sew);
        INT_ANDN, INT_BREV, INT_BREV8, INT_REV8, INT_CLZ, INT_CTZ, INT_CPOP, INT_ROL, INT_ROR:
        r = bit_manip(op, sew, a, b);
        INT_CLMUL, INT_CLMULH: r = carry_less(op, a, b);
        INT_ZEXT: r = a;
        INT_SEXT: r = word_t'(sign_ext(a, sew >> uop.ext_ratio)) & width_mask(sew);
        INT_NSRL, INT_NSRA: begin
          int unsigned amount;
          wide_t wa;
          amount = int'(b & word_t'(2 * sew - 1));
          wa = (op == INT_NSRA) ? sign_ext(a, 2 * sew) : wide_t'(a);
          r = word_t'($signed(wa) >>> amount) & width_mask(sew);
        end
        INT_MERGE: r = alu(op, sew, a, b, !uop.masked || mask_bit, index);
        default: r = alu(op, sew, a, b, uop.masked && mask_bit, index);
      endcase

      if (uop.mask_dst) begin
        int unsigned position;
        position = (uop.eg * (64 / sew) + k) % 64;
        if (body && (!uop.masked || uses_v0_data(op) || mask_bit)) begin
          effect.data[position]   = r[0];
          effect.enable[position] = 1'b1;
        end
      end else if (active) begin
        effect.data |= (r & width_mask(dest_w)) << (k * dest_w);
        effect.enable |= width_mask(dest_w) << (k * dest_w);
      end
    end
    return effect;
  endfunction

  // ---------------------------------------------------------------------------
  // FP sign, compare and classify, bit-exact from the format definitions
  // ---------------------------------------------------------------------------

  function automatic int unsigned fp_mant_w(input int unsigned width);
    return (width == 16) ? 10 : (width == 32) ? 23 : 52;
  endfunction

  function automatic bit fp_is_nan(input word_t x, input int unsigned width);
    word_t mag;
    word_t infinity;
    mag = x & width_mask(width - 1);
    infinity = width_mask(width - 1) & ~width_mask(fp_mant_w(width));
    return mag > infinity;
  endfunction

  function automatic bit fp_is_snan(input word_t x, input int unsigned width);
    return fp_is_nan(x, width) && !x[fp_mant_w(width)-1];
  endfunction

  // Order of two non-NaN values, -1, 0 or 1
  function automatic int fp_order(input word_t a, input word_t b, input int unsigned width);
    word_t mag_a;
    word_t mag_b;
    bit sign_a;
    bit sign_b;
    mag_a  = a & width_mask(width - 1);
    mag_b  = b & width_mask(width - 1);
    sign_a = a[width-1];
    sign_b = b[width-1];
    if (mag_a == 0 && mag_b == 0) return 0;
    if (sign_a != sign_b) return sign_a ? -1 : 1;
    if (mag_a == mag_b) return 0;
    return ((mag_a < mag_b) != sign_a) ? -1 : 1;
  endfunction

  function automatic word_t fp_class(input word_t x, input int unsigned width);
    word_t mag;
    word_t infinity;
    bit sign;
    mag = x & width_mask(width - 1);
    infinity = width_mask(width - 1) & ~width_mask(fp_mant_w(width));
    sign = x[width-1];
    if (fp_is_nan(x, width)) return fp_is_snan(x, width) ? word_t'(1 << 8) : word_t'(1 << 9);
    if (mag == infinity) return sign ? word_t'(1 << 0) : word_t'(1 << 7);
    if (mag == 0) return sign ? word_t'(1 << 3) : word_t'(1 << 4);
    if ((mag & infinity) == 0) return sign ? word_t'(1 << 2) : word_t'(1 << 5);
    return sign ? word_t'(1 << 1) : word_t'(1 << 6);
  endfunction

  function automatic word_t fp_canonical_nan(input int unsigned width);
    return (width == 16) ? 64'h7e00 : (width == 32) ? 64'h7fc0_0000 : 64'h7ff8_0000_0000_0000;
  endfunction

  // Exact conversion of a non-NaN value to the format twice as wide
  function automatic word_t fp_widen(input word_t x, input int unsigned width);
    int unsigned mant_w;
    int unsigned exp_w;
    int unsigned wide_mant_w;
    int unsigned wide_exp_w;
    int bias;
    int wide_bias;
    bit sign;
    word_t exponent;
    word_t mantissa;
    word_t wide_exponent;
    word_t wide_mantissa;
    mant_w = fp_mant_w(width);
    exp_w = width - 1 - mant_w;
    wide_mant_w = fp_mant_w(2 * width);
    wide_exp_w = 2 * width - 1 - wide_mant_w;
    bias = (1 << (exp_w - 1)) - 1;
    wide_bias = (1 << (wide_exp_w - 1)) - 1;
    sign = x[width-1];
    exponent = (x >> mant_w) & width_mask(exp_w);
    mantissa = x & width_mask(mant_w);
    if (exponent == width_mask(exp_w)) begin
      wide_exponent = width_mask(wide_exp_w);
      wide_mantissa = '0;
    end else if (exponent == 0 && mantissa == 0) begin
      wide_exponent = '0;
      wide_mantissa = '0;
    end else if (exponent == 0) begin
      int lead;
      lead = 0;
      for (int b = 0; b < 64; b++) if (mantissa[b]) lead = b;
      wide_exponent = {32'd0, 32'(lead + 1 - bias - int'(mant_w) + wide_bias)};
      wide_mantissa = (mantissa << (wide_mant_w - lead)) & width_mask(wide_mant_w);
    end else begin
      wide_exponent = {32'd0, 32'(int'(exponent) - bias + wide_bias)};
      wide_mantissa = mantissa << (wide_mant_w - mant_w);
    end
    return (word_t'(sign) << (2 * width - 1)) | (wide_exponent << wide_mant_w) | wide_mantissa;
  endfunction

  // Execute an FMA multiply by +1.0 or -1.0 (the scalar), exact in every format
  function automatic effect_t exec_fma_unit_mul(input int unsigned lane, input uop_t uop,
                                                input word_t regs[NUM_WORDS],
                                                output logic [4:0] flags);
    /* verilator no_inline_task */
    effect_t effect;
    int unsigned sew;
    int unsigned dest_w;
    int unsigned slots;
    wide_t v0;
    bit negate;
    sew = 8 << uop.sew;
    dest_w = uop.wide_dst ? 2 * sew : sew;
    slots = 64 / dest_w;
    v0 = {regs[1], regs[0]};
    negate = uop.scalar[sew-1];
    effect = '0;
    flags = '0;
    for (int unsigned k = 0; k < slots; k++) begin
      int unsigned index;
      bit active;
      word_t a;
      word_t r;
      index = uop.eg * (256 / dest_w) + 4 * k + lane;
      active = (index >= uop.vstart) && (index < uop.vl) && (!uop.masked || v0[index/4]);
      a = uop.wide_dst ? get_elem(regs[uop.vs2_word], sew, uop.src_part[0] * (32 / sew) + k) :
          get_elem(regs[uop.vs2_word], sew, k);
      if (fp_is_nan(a, sew)) begin
        r = fp_canonical_nan(dest_w);
        if (active && fp_is_snan(a, sew)) flags[4] = 1'b1;
      end else begin
        r = negate ? (a ^ (word_t'(1) << (sew - 1))) : a;
        if (uop.wide_dst) r = fp_widen(r, sew);
      end
      if (active) begin
        effect.data |= (r & width_mask(dest_w)) << (k * dest_w);
        effect.enable |= width_mask(dest_w) << (k * dest_w);
      end
    end
    return effect;
  endfunction

  // Execute one FPU micro-op of one lane, with the flags ORed over active elements
  function automatic effect_t exec_fpu(input int unsigned lane, input uop_t uop,
                                       input word_t regs[NUM_WORDS], output logic [4:0] flags);
    /* verilator no_inline_task */
    effect_t effect;
    fpu_op_e op;
    int unsigned sew;
    int unsigned slots;
    wide_t v0;
    op = fpu_op_e'(uop.op);
    sew = 8 << uop.sew;
    slots = 64 / sew;
    v0 = {regs[1], regs[0]};
    effect = '0;
    flags = '0;
    for (int unsigned k = 0; k < slots; k++) begin
      int unsigned index;
      bit mask_bit;
      bit active;
      bit invalid;
      bit any_nan;
      bit any_snan;
      int order;
      word_t a;
      word_t b;
      word_t r;
      index = uop.eg * (256 / sew) + 4 * k + lane;
      mask_bit = v0[index/4];
      active = (index >= uop.vstart) && (index < uop.vl)
               && (!uop.masked || op == FPU_MERGE || mask_bit);
      a = get_elem(regs[uop.vs2_word], sew, k);
      b = uop.scalar_op ? (uop.scalar & width_mask(sew)) : get_elem(regs[uop.vs1_word], sew, k);
      any_nan = fp_is_nan(a, sew) || fp_is_nan(b, sew);
      any_snan = fp_is_snan(a, sew) || fp_is_snan(b, sew);
      order = any_nan ? 2 : fp_order(a, b, sew);
      invalid = 1'b0;
      unique case (op)
        FPU_MERGE: r = (!uop.masked || mask_bit) ? b : a;
        FPU_MV: r = b;
        FPU_SGNJ: r = (a & width_mask(sew - 1)) | (b & ~width_mask(sew - 1));
        FPU_SGNJN: r = (a & width_mask(sew - 1)) | (~b & ~width_mask(sew - 1));
        FPU_SGNJX: r = a ^ (b & ~width_mask(sew - 1));
        FPU_CLASS: r = fp_class(a, sew);
        FPU_MFEQ: begin
          r = word_t'(order == 0);
          invalid = any_snan;
        end
        FPU_MFNE: begin
          r = word_t'(order != 0);
          invalid = any_snan;
        end
        FPU_MFLT: begin
          r = word_t'(order == -1);
          invalid = any_nan;
        end
        FPU_MFLE: begin
          r = word_t'(order == -1 || order == 0);
          invalid = any_nan;
        end
        FPU_MFGT: begin
          r = word_t'(order == 1);
          invalid = any_nan;
        end
        FPU_MFGE: begin
          r = word_t'(order == 1 || order == 0);
          invalid = any_nan;
        end
        default: r = '0;
      endcase
      if (active) begin
        if (invalid) flags[4] = 1'b1;
        if (uop.mask_dst) begin
          int unsigned position;
          position = (uop.eg * (64 / sew) + k) % 64;
          effect.data[position] = r[0];
          effect.enable[position] = 1'b1;
        end else begin
          effect.data |= (r & width_mask(sew)) << (k * sew);
          effect.enable |= width_mask(sew) << (k * sew);
        end
      end
    end
    return effect;
  endfunction

endpackage

// Integer lane unit

module spw_int_unit
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_int_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    output logic ready_o,
    input int_op_e op_i,
    input ew_e sew_i,
    input logic wide_dst_i,
    input logic wide_vs2_i,
    input logic narrow_i,
    input logic [1:0] ext_ratio_i,
    input logic [2:0] src_part_i,
    input eg_idx_t eg_i,
    input logic masked_i,
    input logic [7:0] v0_i,
    input lane_word_t a_i,
    input lane_word_t a_hi_i,
    input lane_word_t b_i,
    input lane_word_t c_i,
    input logic [1:0] vxrm_i,

    output logic valid_o,
    output lane_word_t result_o,
    output logic [7:0] mask_o,
    output logic [7:0] sat_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned Bytes = LANE_WORD_BYTES;
  localparam int unsigned AmountW = 6;
  localparam int unsigned AdderW = 9 * Bytes;
  localparam int unsigned AdderLevels = $clog2(AdderW);
  localparam logic [1:0] LaneBits = LaneId[1:0];

  localparam int unsigned ByteCountW = 4;
  localparam int unsigned CountW = 7;

  typedef logic [AmountW-1:0] amount_t;
  typedef logic [Slots-1:0] slot_mask_t;
  typedef logic [ByteCountW-1:0] byte_count_t;

  // Element widths are 8 << code
  function automatic lane_word_t extend(input lane_word_t source, input ew_e source_ew,
                                        input ew_e dest_ew, input logic is_signed);
    lane_word_t result;
    for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
      int unsigned element;
      int unsigned offset;
      logic [5:0] source_bit;
      element = p >> (3 + dest_ew);
      offset = p & ((8 << dest_ew) - 1);
      source_bit = 6'((element << (3 + source_ew)) + offset);
      if (offset < (8 << source_ew)) begin
        result[p] = source[source_bit];
      end else begin
        result[p] = is_signed && source[6'((element<<(3+source_ew))+(8<<source_ew)-1)];
      end
    end
    return result;
  endfunction

  // Take the low log2(width) bits of every element as its shift amount
  function automatic amount_t [Slots-1:0] element_amounts(input lane_word_t source, input ew_e ew);
    amount_t [Slots-1:0] result;
    for (int unsigned k = 0; k < Slots; k++) begin
      unique case (ew)
        EW8: result[k] = amount_t'(source[8*k+:3]);
        EW16: result[k] = amount_t'(source[16*(k%4)+:4]);
        EW32: result[k] = amount_t'(source[32*(k%2)+:5]);
        default: result[k] = amount_t'(source[5:0]);
      endcase
    end
    return result;
  endfunction

  // Reverse the order of the bits (chunk_shift 0) or bytes (chunk_shift 3) of each element
  function automatic lane_word_t reverse_chunks(input lane_word_t source, input ew_e ew,
                                                input int unsigned chunk_shift);
    lane_word_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
          int unsigned width;
          int unsigned offset;
          int unsigned chunk;
          logic [5:0] position;
          width = 8 << w;
          offset = p & (width - 1);
          chunk = (width >> chunk_shift) - 1 - (offset >> chunk_shift);
          position = 6'((p - offset) + (chunk << chunk_shift) + (offset & ((1 << chunk_shift) - 1)));
          result[p] = source[position];
        end
      end
    end
    return result;
  endfunction

  function automatic byte_count_t byte_ones(input logic [7:0] value);
    byte_count_t result;
    result = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      result = result + byte_count_t'(value[i]);
    end
    return result;
  endfunction

  function automatic byte_count_t byte_trailing_zeros(input logic [7:0] value);
    byte_count_t result;
    result = byte_count_t'(8);
    for (int i = 7; i >= 0; i--) begin
      if (value[i]) begin
        result = byte_count_t'(i);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline select
  // ---------------------------------------------------------------------------

  logic alu_valid;
  logic mul_valid;
  logic div_valid;
  logic fixp_valid;
  logic clmul_valid;

  // Only a divide waits for ready_o, the other pipelines take a micro-op in every cycle
  always_comb begin
    alu_valid   = 1'b0;
    mul_valid   = 1'b0;
    div_valid   = 1'b0;
    fixp_valid  = 1'b0;
    clmul_valid = 1'b0;
    unique case (op_i) inside
      [INT_MUL : INT_WMACCUS], INT_SMUL: mul_valid = valid_i;
      [INT_DIVU : INT_REM]: div_valid = valid_i && ready_o;
      [INT_SADDU : INT_ASUB], [INT_SSRL : INT_NCLIP]: fixp_valid = valid_i;
      [INT_CLMUL : INT_CLMULH]: clmul_valid = valid_i;
      default: alu_valid = valid_i;
    endcase
  end

  logic alu_valid_q;
  lane_word_t alu_result_q;

  // ---------------------------------------------------------------------------
  // Stage 1, operand preparation
  // ---------------------------------------------------------------------------

  ew_e compute_ew;
  logic widen_signed;
  lane_word_t prep_a;
  lane_word_t prep_b;
  lane_word_t prep_pass;
  slot_mask_t prep_carry;
  logic prep_invert;
  logic [AdderW-1:0] prep_split_a;
  logic [AdderW-1:0] prep_split_b;
  amount_t [Slots-1:0] scalar_amount;
  amount_t [Slots-1:0] wide_amount;
  amount_t [Slots-1:0] rotate_amount;
  amount_t [Slots-1:0] prep_amount_lo;
  amount_t [Slots-1:0] prep_amount_hi;
  lane_word_t prep_a_hi;
  lane_word_t reversed;
  lane_word_t count_source;
  byte_count_t [Bytes-1:0] prep_count;
  int_bytes_t prep_zero;

  logic s1_valid_q;
  int_op_e s1_op_q;
  ew_e s1_ew_q;
  ew_e s1_sew_q;
  logic s1_masked_q;
  slot_mask_t s1_v0_q;
  lane_word_t s1_a_q;
  lane_word_t s1_a_hi_q;
  lane_word_t s1_b_q;
  lane_word_t s1_pass_q;
  logic [AdderW-1:0] s1_split_a_q;
  logic [AdderW-1:0] s1_split_b_q;
  amount_t [Slots-1:0] s1_amount_lo_q;
  amount_t [Slots-1:0] s1_amount_hi_q;
  byte_count_t [Bytes-1:0] s1_count_q;
  int_bytes_t s1_zero_q;

  always_comb begin
    compute_ew = (wide_dst_i || narrow_i) ? ew_e'(sew_i + 2'd1) : sew_i;
    widen_signed = (op_i == INT_WADD) || (op_i == INT_WSUB);

    // Widen or swap the adder operands
    prep_a = a_i;
    prep_b = b_i;
    if (wide_dst_i) begin
      prep_b = extend(b_i, sew_i, compute_ew, widen_signed);
      if (!wide_vs2_i) begin
        prep_a = extend(a_i, sew_i, compute_ew, widen_signed);
      end
    end
    if (op_i == INT_RSUB) begin
      prep_a = b_i;
      prep_b = a_i;
    end

    // Carry in per slot, subtraction as a + ~b + 1
    unique case (op_i)
      INT_ADD, INT_WADDU, INT_WADD: begin
        prep_invert = 1'b0;
        prep_carry  = '0;
      end
      INT_ADC, INT_MADC: begin
        prep_invert = 1'b0;
        prep_carry  = masked_i ? v0_i : '0;
      end
      INT_SBC, INT_MSBC: begin
        prep_invert = 1'b1;
        prep_carry  = masked_i ? ~v0_i : '1;
      end
      default: begin
        prep_invert = 1'b1;
        prep_carry  = '1;
      end
    endcase

    // Give each byte a spacer bit below it, which injects the slot carry at an element
    // boundary and passes the byte carry on inside an element
    for (int unsigned j = 0; j < Bytes; j++) begin
      logic boundary;
      logic spacer_a;
      logic spacer_b;
      boundary = (j & ((1 << compute_ew) - 1)) == 0;
      spacer_a = boundary ? prep_carry[byte_slot(j, compute_ew)] : 1'b1;
      spacer_b = boundary ? prep_carry[byte_slot(j, compute_ew)] : 1'b0;
      prep_split_a[9*j+:9] = {prep_a[8*j+:8], spacer_a};
      prep_split_b[9*j+:9] = {prep_b[8*j+:8] ^ {8{prep_invert}}, spacer_b};
    end

    // Shift amounts, narrowing takes slot k of the upper source word from slot k + 32/SEW
    scalar_amount = element_amounts(b_i, sew_i);
    wide_amount   = element_amounts(prep_b, compute_ew);
    for (int unsigned k = 0; k < Slots; k++) begin
      rotate_amount[k] = amount_t'(-scalar_amount[k]) & amount_t'((8 << sew_i) - 1);
    end
    if (narrow_i) begin
      for (int unsigned k = 0; k < Slots; k++) begin
        unique case (sew_i)
          EW8: begin
            prep_amount_lo[k] = amount_t'(b_i[8*(k%4)+:4]);
            prep_amount_hi[k] = amount_t'(b_i[8*(k%4)+32+:4]);
          end
          EW16: begin
            prep_amount_lo[k] = amount_t'(b_i[16*(k%2)+:5]);
            prep_amount_hi[k] = amount_t'(b_i[16*(k%2)+32+:5]);
          end
          default: begin
            prep_amount_lo[k] = amount_t'(b_i[5:0]);
            prep_amount_hi[k] = amount_t'(b_i[37:32]);
          end
        endcase
      end
    end else if (op_i == INT_WSLL) begin
      prep_amount_lo = wide_amount;
      prep_amount_hi = wide_amount;
    end else if (op_i == INT_ROR) begin
      prep_amount_lo = rotate_amount;
      prep_amount_hi = scalar_amount;
    end else if (op_i == INT_ROL) begin
      prep_amount_lo = scalar_amount;
      prep_amount_hi = rotate_amount;
    end else begin
      prep_amount_lo = scalar_amount;
      prep_amount_hi = scalar_amount;
    end

    // Send vs2 to both shifters for a rotate, the right one through the upper word
    prep_a_hi = (op_i inside {INT_ROL, INT_ROR}) ? a_i : a_hi_i;

    // Extension, element index and reversals go straight to the result
    reversed  = reverse_chunks(a_i, sew_i, 0);
    if (op_i == INT_VID) begin
      for (int unsigned j = 0; j < Bytes; j++) begin
        logic [ 2:0] slot;
        logic [12:0] index;
        slot = byte_slot(j, sew_i);
        index = (13'(eg_i) << (3'd5 - 3'(sew_i))) + (13'(slot) << 2) + 13'(LaneBits);
        prep_pass[8*j+:8] = 8'(index >> (8 * (j & ((1 << sew_i) - 1))));
      end
    end else begin
      prep_pass = extend(
        a_i >> (7'(src_part_i) << (3'd6 - 3'(ext_ratio_i))),
        ew_e'(sew_i - ext_ratio_i),
        sew_i,
        op_i == INT_SEXT
      );
    end
    unique case (op_i)
      INT_BREV:  prep_pass = reversed;
      INT_BREV8: prep_pass = reverse_chunks(a_i, EW8, 0);
      INT_REV8:  prep_pass = reverse_chunks(a_i, sew_i, 3);
      default:   ;
    endcase

    // Count per byte, leading zeros as trailing zeros of the reversed element
    count_source = (op_i == INT_CLZ) ? reversed : a_i;
    for (int unsigned j = 0; j < Bytes; j++) begin
      prep_count[j] = (op_i == INT_CPOP) ? byte_ones(count_source[8*j+:8]) :
          byte_trailing_zeros(count_source[8*j+:8]);
      prep_zero[j] = count_source[8*j+:8] == 8'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= alu_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alu_valid) begin
      s1_op_q <= op_i;
      s1_ew_q <= compute_ew;
      s1_sew_q <= sew_i;
      s1_masked_q <= masked_i;
      s1_v0_q <= v0_i;
      s1_a_q <= prep_a;
      s1_a_hi_q <= prep_a_hi;
      s1_b_q <= prep_b;
      s1_pass_q <= prep_pass;
      s1_split_a_q <= prep_split_a;
      s1_split_b_q <= prep_split_b;
      s1_amount_lo_q <= prep_amount_lo;
      s1_amount_hi_q <= prep_amount_hi;
      s1_count_q <= prep_count;
      s1_zero_q <= prep_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, arithmetic
  // ---------------------------------------------------------------------------

  logic [AdderW-1:0] generate_tree[AdderLevels+1];
  logic [AdderW-1:0] propagate_tree[AdderLevels+1];
  logic [AdderW:0] split_sum;
  lane_word_t sum;
  slot_mask_t carry_out;
  slot_mask_t equal;
  slot_mask_t less_unsigned;
  slot_mask_t less_signed;
  slot_mask_t compare;
  lane_word_t min_max;
  lane_word_t merge;
  lane_word_t [3:0] shift_left;
  lane_word_t [3:0] shift_right_lo;
  lane_word_t [3:0] shift_right_hi;
  lane_word_t shifted;
  lane_word_t rotated;
  lane_word_t narrowed;
  lane_word_t counted;
  lane_word_t result;
  logic arithmetic_shift;

  assign arithmetic_shift  = (s1_op_q == INT_SRA) || (s1_op_q == INT_NSRA);

  // Kogge-Stone add of the spaced operands, so the carry chain is log2 deep
  assign generate_tree[0]  = s1_split_a_q & s1_split_b_q;
  assign propagate_tree[0] = s1_split_a_q ^ s1_split_b_q;

  for (genvar level = 0; level < AdderLevels; level++) begin : g_prefix
    localparam int unsigned Span = 1 << level;
    assign generate_tree[level+1] = generate_tree[level]
        | (propagate_tree[level] & (generate_tree[level] << Span));
    assign propagate_tree[level+1] = propagate_tree[level]
        & ((propagate_tree[level] << Span) | ~({AdderW{1'b1}} << Span));
  end

  always_comb begin
    split_sum = {
      generate_tree[AdderLevels][AdderW-1],
      propagate_tree[0] ^ {generate_tree[AdderLevels][AdderW-2:0], 1'b0}
    };
    for (int unsigned j = 0; j < Bytes; j++) begin
      sum[8*j+:8] = split_sum[9*j+1+:8];
    end
  end

  // Per-slot carry out, equality and order
  always_comb begin
    carry_out = '0;
    equal = '0;
    less_unsigned = '0;
    less_signed = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      int unsigned last_byte;
      logic sign_a;
      logic sign_b;
      last_byte = ((k + 1) << s1_ew_q) - 1;
      sign_a = 1'b0;
      sign_b = 1'b0;
      if (last_byte < Bytes) begin
        carry_out[k] = (last_byte == Bytes - 1) ? split_sum[9*Bytes] : split_sum[9*(last_byte+1)];
        sign_a = s1_a_q[8*last_byte+7];
        sign_b = s1_b_q[8*last_byte+7];
        equal[k] = 1'b1;
        for (int unsigned j = 0; j < Bytes; j++) begin
          if (byte_slot(j, s1_ew_q) == 3'(k) && (s1_a_q[8*j+:8] != s1_b_q[8*j+:8])) begin
            equal[k] = 1'b0;
          end
        end
        less_unsigned[k] = !carry_out[k];
        less_signed[k]   = (sign_a != sign_b) ? sign_a : less_unsigned[k];
      end
    end
  end

  // Compare to mask
  always_comb begin
    unique case (s1_op_q)
      INT_MSEQ:  compare = equal;
      INT_MSNE:  compare = ~equal;
      INT_MSLTU: compare = less_unsigned;
      INT_MSLT:  compare = less_signed;
      INT_MSLEU: compare = less_unsigned | equal;
      INT_MSLE:  compare = less_signed | equal;
      INT_MSGTU: compare = ~(less_unsigned | equal);
      INT_MSGT:  compare = ~(less_signed | equal);
      INT_MADC:  compare = carry_out;
      INT_MSBC:  compare = ~carry_out;
      default:   compare = '0;
    endcase
  end

  // Minimum, maximum and merge
  always_comb begin
    slot_mask_t take_b;
    unique case (s1_op_q)
      INT_MINU: take_b = ~less_unsigned;
      INT_MIN:  take_b = ~less_signed;
      INT_MAXU: take_b = less_unsigned;
      default:  take_b = less_signed;
    endcase
    min_max = (s1_b_q & slot_bits(take_b, s1_ew_q)) | (s1_a_q & ~slot_bits(take_b, s1_ew_q));
    merge = s1_masked_q ?
        ((s1_b_q & slot_bits(s1_v0_q, s1_ew_q)) | (s1_a_q & ~slot_bits(s1_v0_q, s1_ew_q))) : s1_b_q;
  end

  // Shifters at each element width
  for (genvar w = 0; w < 4; w++) begin : g_shift
    localparam int unsigned Width = 8 << w;
    localparam int unsigned Count = LANE_WORD_W / Width;
    always_comb begin
      for (int unsigned k = 0; k < Count; k++) begin
        logic [Width-1:0] element_lo;
        logic [Width-1:0] element_hi;
        element_lo = s1_a_q[k*Width+:Width];
        element_hi = s1_a_hi_q[k*Width+:Width];
        shift_left[w][k*Width+:Width] = element_lo << s1_amount_lo_q[k];
        shift_right_lo[w][k*Width+:Width] = Width
            '($signed({arithmetic_shift && element_lo[Width-1], element_lo}) >>> s1_amount_lo_q[k]);
        shift_right_hi[w][k*Width+:Width] = Width
            '($signed({arithmetic_shift && element_hi[Width-1], element_hi}) >>> s1_amount_hi_q[k]);
      end
    end
  end

  // Pick the shift width and pack narrowing results
  always_comb begin
    shifted = (s1_op_q inside {INT_SLL, INT_WSLL}) ? shift_left[s1_ew_q] : shift_right_lo[s1_ew_q];
    rotated = shift_left[s1_ew_q] | shift_right_hi[s1_ew_q];
    for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
      int unsigned slot;
      int unsigned offset;
      int unsigned half_slots;
      logic [5:0] source_bit;
      slot = p >> (3 + s1_sew_q);
      offset = p & ((8 << s1_sew_q) - 1);
      half_slots = 4 >> s1_sew_q;
      if (slot < half_slots) begin
        source_bit  = 6'((slot << (4 + s1_sew_q)) + offset);
        narrowed[p] = shift_right_lo[s1_ew_q][source_bit];
      end else begin
        source_bit  = 6'(((slot - half_slots) << (4 + s1_sew_q)) + offset);
        narrowed[p] = shift_right_hi[s1_ew_q][source_bit];
      end
    end
  end

  // Add byte counts into element counts. A trailing-zero count takes in the upper half only
  // past an all-zero lower half.
  always_comb begin
    logic count_all;
    logic [ByteCountW:0] count_16[4];
    logic [ByteCountW+1:0] count_32[2];
    logic [CountW-1:0] count_64;
    logic [3:0] zero_16;
    logic zero_32;
    count_all = s1_op_q == INT_CPOP;
    for (int unsigned k = 0; k < 4; k++) begin
      count_16[k] = (ByteCountW + 1)'(s1_count_q[2*k]);
      if (count_all || s1_zero_q[2*k]) begin
        count_16[k] = count_16[k] + (ByteCountW + 1)'(s1_count_q[2*k+1]);
      end
      zero_16[k] = s1_zero_q[2*k] && s1_zero_q[2*k+1];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      count_32[k] = (ByteCountW + 2)'(count_16[2*k]);
      if (count_all || zero_16[2*k]) begin
        count_32[k] = count_32[k] + (ByteCountW + 2)'(count_16[2*k+1]);
      end
    end
    zero_32  = zero_16[0] && zero_16[1];
    count_64 = CountW'(count_32[0]);
    if (count_all || zero_32) begin
      count_64 = count_64 + CountW'(count_32[1]);
    end

    // Place each count at the bottom of its element
    counted = '0;
    unique case (s1_ew_q)
      EW8: begin
        for (int unsigned k = 0; k < 8; k++) counted[8*k+:8] = 8'(s1_count_q[k]);
      end
      EW16: begin
        for (int unsigned k = 0; k < 4; k++) counted[16*k+:16] = 16'(count_16[k]);
      end
      EW32: begin
        for (int unsigned k = 0; k < 2; k++) counted[32*k+:32] = 32'(count_32[k]);
      end
      default: counted = LANE_WORD_W'(count_64);
    endcase
  end

  // Result select
  always_comb begin
    unique case (s1_op_q)
      INT_ADD, INT_SUB, INT_RSUB, INT_ADC, INT_SBC, INT_WADDU, INT_WADD, INT_WSUBU, INT_WSUB:
      result = sum;
      INT_AND, INT_MAND: result = s1_a_q & s1_b_q;
      INT_OR, INT_MOR: result = s1_a_q | s1_b_q;
      INT_XOR, INT_MXOR: result = s1_a_q ^ s1_b_q;
      INT_MNAND: result = ~(s1_a_q & s1_b_q);
      INT_MANDN, INT_ANDN: result = s1_a_q & ~s1_b_q;
      INT_MNOR: result = ~(s1_a_q | s1_b_q);
      INT_MORN: result = s1_a_q | ~s1_b_q;
      INT_MXNOR: result = ~(s1_a_q ^ s1_b_q);
      INT_SLL, INT_SRL, INT_SRA, INT_WSLL: result = shifted;
      INT_ROL, INT_ROR: result = rotated;
      INT_CLZ, INT_CTZ, INT_CPOP: result = counted;
      INT_NSRL, INT_NSRA: result = narrowed;
      INT_MINU, INT_MIN, INT_MAXU, INT_MAX: result = min_max;
      INT_MERGE: result = merge;
      INT_MV: result = s1_b_q;
      INT_ZEXT, INT_SEXT, INT_VID, INT_BREV, INT_BREV8, INT_REV8: result = s1_pass_q;
      default: result = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_valid_q <= 1'b0;
    end else begin
      alu_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      alu_result_q <= result;
      mask_o <= compare;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier, divider and fixed point
  // ---------------------------------------------------------------------------

  mul_ctrl_t mul_ctrl;
  logic mul_valid_q;
  lane_word_t mul_result_q;
  slot_mask_t mul_sat_q;
  logic div_valid_q;
  lane_word_t div_result_q;
  logic fixp_valid_q;
  lane_word_t fixp_result_q;
  slot_mask_t fixp_sat_q;
  logic clmul_valid_q;
  lane_word_t clmul_result_q;

  // Decode the multiply ahead of the multiplier, whose first stage is full
  always_comb begin
    mul_ctrl.ew = wide_dst_i ? ew_e'(sew_i + 2'd1) : sew_i;
    mul_ctrl.swap = (op_i == INT_MADD) || (op_i == INT_NMSUB);
    mul_ctrl.negate = (op_i == INT_NMSAC) || (op_i == INT_NMSUB);
    mul_ctrl.accumulate = op_i inside {INT_MACC, INT_NMSAC, INT_MADD, INT_NMSUB, INT_WMACC,
                                       INT_WMACCU, INT_WMACCSU, INT_WMACCUS};

    // Signedness of vs2 (x) and of vs1 or the scalar (y)
    unique case (op_i)
      INT_MULH, INT_SMUL, INT_WMUL, INT_WMACC: {mul_ctrl.x_signed, mul_ctrl.y_signed} = 2'b11;
      INT_MULHSU, INT_WMULSU, INT_WMACCUS: {mul_ctrl.x_signed, mul_ctrl.y_signed} = 2'b10;
      INT_WMACCSU: {mul_ctrl.x_signed, mul_ctrl.y_signed} = 2'b01;
      default: {mul_ctrl.x_signed, mul_ctrl.y_signed} = 2'b00;
    endcase

    unique case (op_i)
      INT_MULH, INT_MULHU, INT_MULHSU: mul_ctrl.pick = PICK_HIGH;
      INT_SMUL: mul_ctrl.pick = PICK_ROUNDED;
      default: mul_ctrl.pick = PICK_LOW;
    endcase
  end

  spw_int_mul u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mul_valid),
      .ctrl_i    (mul_ctrl),
      .sew_i     (sew_i),
      .wide_dst_i(wide_dst_i),
      .a_i       (a_i),
      .b_i       (b_i),
      .c_i       (c_i),
      .vxrm_i    (vxrm_i),
      .valid_o   (mul_valid_q),
      .result_o  (mul_result_q),
      .sat_o     (mul_sat_q)
  );

  spw_int_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (div_valid),
      .ready_o (ready_o),
      .op_i    (op_i),
      .sew_i   (sew_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .valid_o (div_valid_q),
      .result_o(div_result_q)
  );

  spw_int_fixp u_fixp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (fixp_valid),
      .op_i    (op_i),
      .sew_i   (sew_i),
      .narrow_i(narrow_i),
      .a_i     (a_i),
      .a_hi_i  (a_hi_i),
      .b_i     (b_i),
      .vxrm_i  (vxrm_i),
      .valid_o (fixp_valid_q),
      .result_o(fixp_result_q),
      .sat_o   (fixp_sat_q)
  );

  spw_int_clmul u_clmul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (clmul_valid),
      .op_i    (op_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .valid_o (clmul_valid_q),
      .result_o(clmul_result_q)
  );

  // Merge the pipelines, the port never lets two results leave in one cycle
  assign valid_o = alu_valid_q || mul_valid_q || div_valid_q || fixp_valid_q || clmul_valid_q;
  assign result_o = ({LANE_WORD_W{alu_valid_q}} & alu_result_q)
      | ({LANE_WORD_W{mul_valid_q}} & mul_result_q)
      | ({LANE_WORD_W{div_valid_q}} & div_result_q)
      | ({LANE_WORD_W{fixp_valid_q}} & fixp_result_q)
      | ({LANE_WORD_W{clmul_valid_q}} & clmul_result_q);
  assign sat_o = ({Slots{mul_valid_q}} & mul_sat_q) | ({Slots{fixp_valid_q}} & fixp_sat_q);

`ifndef SYNTHESIS
  one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alu_valid_q, mul_valid_q, div_valid_q, fixp_valid_q, clmul_valid_q}
  ));

  divide_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && (op_i inside {[INT_DIVU : INT_REM]}) |-> ready_o);

  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> (op_i <= INT_WSLL) || mul_valid || div_valid || fixp_valid || clmul_valid);
`endif

endmodule

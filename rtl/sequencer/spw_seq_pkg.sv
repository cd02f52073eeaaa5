// Sequencer types and micro-op expansion

package spw_seq_pkg;

  import spw_pkg::*;
  import spw_if_pkg::*;

  // Helpers take whole instruction structs and read only a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned EG_SHIFT = $clog2(EG_BYTES);
  localparam int unsigned MASK_EG_SHIFT = $clog2(EG_W);
  localparam int unsigned WORD_SHIFT = $clog2(WORDS_PER_REG);

  typedef enum logic [1:0] {
    ENTRY_FREE  = 2'd0,
    ENTRY_LIVE  = 2'd1,
    ENTRY_DRAIN = 2'd2
  } entry_state_e;

  // Window entry, fixed when it enters
  typedef struct packed {
    vinsn_t insn;
    logic empty;
    eg_idx_t first_eg;
    eg_idx_t last_eg;
    eg_idx_t index_first_eg;
    eg_idx_t index_last_eg;
    word_idx_t vs1_last_word;
    word_idx_t vs2_last_word;
    eg_idx_t seg_last_eg;
    uop_eg_t last_step;
  } entry_t;

  // One expanded micro-op
  typedef struct packed {
    uop_eg_t eg;
    logic init;
    logic last;
    word_idx_t vd_word;
    word_idx_t vs1_word;
    word_idx_t vs2_word;
    logic [2:0] src_part;
    logic mask_first;
    logic mask_last;
    logic rd_vs1;
    logic rd_vs2;
    logic rd_vd;
    logic rd_v0;
  } uop_state_t;

  // Words of one register group
  function automatic word_idx_t base_word(input preg_t r);
    return word_idx_t'(r) << WORD_SHIFT;
  endfunction

  // Words from lo to hi of one register operand
  typedef struct packed {
    logic valid;
    word_idx_t lo;
    word_idx_t hi;
  } word_span_t;

  function automatic word_span_t span(input logic valid, input word_idx_t lo, input word_idx_t hi);
    word_span_t result;
    result.valid = valid;
    result.lo = lo;
    result.hi = hi;
    return result;
  endfunction

  function automatic word_span_t group_span(input vopnd_t opnd);
    word_idx_t lo;
    lo = base_word(opnd.base);
    return span(opnd.valid, lo, lo + ((word_idx_t'(WORDS_PER_REG) << opnd.emul_log2) - 1'b1));
  endfunction

  // EG index of element i
  function automatic eg_idx_t elem_eg(input vl_t i, input logic [3:0] shift);
    return eg_idx_t'(i >> shift);
  endfunction

  // Element shift of the micro-op EG space
  function automatic logic [3:0] uop_shift(input vinsn_t insn);
    if (insn.mask_dst && insn.vs2.valid && insn.vs2.mask_layout) begin
      return 4'(MASK_EG_SHIFT);
    end
    if (insn.mask_dst) begin
      return 4'(EG_SHIFT) - 4'(insn.sew);
    end
    return 4'(EG_SHIFT) - 4'(insn.vd.eew);
  endfunction

  function automatic logic mask_logical(input vinsn_t insn);
    return insn.mask_dst && insn.vs2.valid && insn.vs2.mask_layout;
  endfunction

  // Mask word written by a mask-destination micro-op
  function automatic uop_eg_t mask_word(input vinsn_t insn, input uop_eg_t g);
    if (mask_logical(insn)) begin
      return g;
    end
    return g >> (3 + insn.sew);
  endfunction

  function automatic word_idx_t dst_word(input vinsn_t insn, input uop_eg_t g);
    if (insn.mask_dst) begin
      return base_word(insn.vd.base) + word_idx_t'(mask_word(insn, g));
    end
    return base_word(insn.vd.base) + word_idx_t'(g);
  endfunction

  function automatic word_idx_t vs1_word(input vinsn_t insn, input uop_eg_t g);
    if (insn.wide_dst) begin
      return base_word(insn.vs1.base) + (word_idx_t'(g) >> 1);
    end
    return base_word(insn.vs1.base) + word_idx_t'(g);
  endfunction

  function automatic word_idx_t vs2_word(input vinsn_t insn, input uop_eg_t g);
    if (insn.narrow) begin
      return base_word(insn.vs2.base) + (word_idx_t'(g) << 1);
    end
    if (insn.ext_ratio != 2'd0) begin
      return base_word(insn.vs2.base) + (word_idx_t'(g) >> insn.ext_ratio);
    end
    if (insn.wide_dst && !insn.wide_vs2) begin
      return base_word(insn.vs2.base) + (word_idx_t'(g) >> 1);
    end
    return base_word(insn.vs2.base) + word_idx_t'(g);
  endfunction

  function automatic logic [2:0] src_part(input vinsn_t insn, input uop_eg_t g);
    if (insn.ext_ratio != 2'd0) begin
      return 3'(g) & ((3'd1 << insn.ext_ratio) - 3'd1);
    end
    if (insn.wide_dst) begin
      return {2'b00, g[0]};
    end
    return 3'd0;
  endfunction

  // Accumulator word of fold step g
  function automatic word_idx_t acc_word(input vinsn_t insn, input uop_eg_t g);
    return base_word(insn.vd.base) + word_idx_t'(g[0]);
  endfunction

  // Micro-op of a reduction fold. The two start micro-ops write the identity into both
  // accumulator words, and fold step g then updates word g mod 2 from source EG g (or half g mod 2
  // of source EG g div 2 when widening).
  function automatic uop_state_t fold_uop(input entry_t entry, input logic init, input uop_eg_t g);
    uop_state_t u;
    vinsn_t insn;
    uop_eg_t step;
    insn = entry.insn;
    step = init ? '0 : g;
    u = '0;
    u.eg = g;
    u.init = init;
    u.last = !init && (g == entry.last_step);
    u.vd_word = acc_word(insn, g);
    u.src_part = init ? 3'd0 : src_part(insn, g);
    if (insn.wide_dst) begin
      u.vs1_word = vs1_word(insn, step);
      u.vs2_word = acc_word(insn, g);
    end else begin
      u.vs1_word = acc_word(insn, g);
      u.vs2_word = vs2_word(insn, step);
    end
    u.rd_vs1 = !init;
    u.rd_vs2 = !init;
    u.rd_v0  = !init && !insn.vm;
    return u;
  endfunction

  // Micro-op g of a lane instruction
  function automatic uop_state_t lane_uop(input entry_t entry, input logic init, input uop_eg_t g);
    uop_state_t u;
    vinsn_t insn;
    insn = entry.insn;
    if (insn.fold) begin
      return fold_uop(entry, init, g);
    end
    u.eg = g;
    u.init = 1'b0;
    u.last = (g == entry.last_step);
    u.vd_word = dst_word(insn, g);
    u.vs1_word = vs1_word(insn, g);
    u.vs2_word = vs2_word(insn, g);
    u.src_part = src_part(insn, g);
    u.mask_first = insn.mask_dst &&
        ((g == uop_eg_t'(entry.first_eg)) || (mask_word(insn, g) != mask_word(insn, g - 1'b1)));
    u.mask_last = insn.mask_dst && (u.last || (mask_word(insn, g) != mask_word(insn, g + 1'b1)));
    u.rd_vs1 = insn.vs1.valid && !insn.scalar_op;
    u.rd_vs2 = insn.vs2.valid;
    u.rd_vd = insn.vd_is_src || u.mask_first;
    u.rd_v0 = !insn.vm;
    return u;
  endfunction

  // Pending spans of a new entry. Read span A holds vs1 of lane and cross-lane instructions and
  // the index group of memory accesses, span B holds vs2 and the data of stores.
  typedef struct packed {
    word_span_t write;
    word_span_t read_a;
    word_span_t read_b;
    logic read_v0;
  } entry_spans_t;

  function automatic entry_spans_t entry_spans(input entry_t entry);
    entry_spans_t spans;
    vinsn_t insn;
    uop_eg_t first;
    word_idx_t lo;
    insn  = entry.insn;
    spans = '0;
    first = uop_eg_t'(entry.first_eg);
    unique case (insn.unit)
      UNIT_FMA, UNIT_FPU, UNIT_INT: begin
        if (!entry.empty && insn.fold) begin
          lo = base_word(insn.vd.base);
          spans.write = span(1'b1, lo, lo + 1'b1);
          if (insn.wide_dst) begin
            spans.read_a = span(1'b1, vs1_word(insn, first), entry.vs1_last_word);
          end else begin
            spans.read_b = span(1'b1, vs2_word(insn, first), entry.vs2_last_word);
          end
          spans.read_v0 = !insn.vm;
        end else if (!entry.empty) begin
          spans.write = span(1'b1, dst_word(insn, first), dst_word(insn, entry.last_step));
          spans.read_a =
              span(insn.vs1.valid && !insn.scalar_op, vs1_word(insn, first), entry.vs1_last_word);
          spans.read_b = span(insn.vs2.valid, vs2_word(insn, first), entry.vs2_last_word);
          spans.read_v0 = !insn.vm;
        end
      end
      UNIT_LOAD, UNIT_STORE: begin
        if (!entry.empty) begin
          lo = base_word(insn.vd.base);
          if (insn.unit == UNIT_LOAD) begin
            spans.write =
                span(1'b1, lo + word_idx_t'(entry.first_eg), lo + word_idx_t'(entry.seg_last_eg));
          end else begin
            spans.read_b =
                span(1'b1, lo + word_idx_t'(entry.first_eg), lo + word_idx_t'(entry.seg_last_eg));
          end
          lo = base_word(insn.vs2.base);
          spans.read_a = span(
              insn.vs2.valid,
              lo + word_idx_t'(entry.index_first_eg),
              lo + word_idx_t'(entry.index_last_eg)
          );
          spans.read_v0 = !insn.vm;
        end
      end
      UNIT_XLANE: begin
        // A read of vd is covered by the write span, which is held just as long
        spans.write = group_span(insn.vd);
        spans.read_a = group_span(insn.vs1);
        spans.read_a.valid = insn.vs1.valid && !insn.scalar_op;
        spans.read_b = group_span(insn.vs2);
        spans.read_v0 = !insn.vm;
      end
      default: ;
    endcase
    return spans;
  endfunction

  // Scoreboard query of one stream head
  typedef struct packed {
    logic valid;
    iid_t iid;
    word_span_t [1:0] read;
    logic read_v0;
    word_span_t write;
  } sb_query_t;

  // Micro-op range of a new instruction
  function automatic entry_t make_entry(input vinsn_t insn);
    entry_t entry;
    logic [3:0] shift;
    vl_t last_elem;
    entry.insn = insn;
    shift = uop_shift(insn);
    last_elem = insn.evl - 1'b1;
    entry.empty = (insn.unit != UNIT_XLANE) && (insn.vstart >= insn.evl);
    entry.first_eg = elem_eg(insn.vstart, shift);
    entry.last_eg = elem_eg(last_elem, shift);
    entry.index_first_eg = elem_eg(insn.vstart, 4'(EG_SHIFT) - 4'(insn.vs2.eew));
    entry.index_last_eg = elem_eg(last_elem, 4'(EG_SHIFT) - 4'(insn.vs2.eew));
    entry.last_step = uop_eg_t'(last_elem >> shift);
    entry.vs1_last_word = vs1_word(insn, entry.last_step);
    entry.vs2_last_word = vs2_word(insn, entry.last_step) + word_idx_t'(insn.narrow);
    entry.seg_last_eg = entry.last_eg + ((eg_idx_t'(insn.nf) << insn.vd.emul_log2) << WORD_SHIFT);
    return entry;
  endfunction

  // Segment field of a memory access
  typedef logic [2:0] field_t;

  // EG j of field f, counted in words from vd across the segment group. A field is one register
  // for a fractional EMUL.
  function automatic eg_idx_t segment_eg(input vinsn_t insn, input field_t f, input eg_idx_t j);
    return ((eg_idx_t'(f) << insn.vd.emul_log2) << WORD_SHIFT) + j;
  endfunction

  // Register read of a memory instruction
  typedef struct packed {
    logic valid;
    lsu_rd_kind_e kind;
    eg_idx_t eg;
    field_t field;
  } mem_read_t;

  function automatic mem_read_t index_or_data(input entry_t entry);
    mem_read_t read;
    read.valid = 1'b0;
    read.kind = LSU_RD_DATA;
    read.eg = entry.first_eg;
    read.field = '0;
    if (entry.insn.vs2.valid) begin
      read.valid = 1'b1;
      read.kind = LSU_RD_INDEX;
      read.eg = entry.index_first_eg;
    end else if (entry.insn.unit == UNIT_STORE) begin
      read.valid = 1'b1;
    end
    return read;
  endfunction

  // Reads go mask words first, then indices, then store data
  function automatic mem_read_t first_mem_read(input entry_t entry);
    mem_read_t read;
    if (entry.empty) begin
      read = '0;
    end else if (!entry.insn.vm) begin
      read.valid = 1'b1;
      read.kind = LSU_RD_MASK;
      read.eg = '0;
      read.field = '0;
    end else begin
      read = index_or_data(entry);
    end
    return read;
  endfunction

  function automatic mem_read_t next_mem_read(input entry_t entry, input mem_read_t read);
    mem_read_t next;
    next = read;
    next.eg = read.eg + 1'b1;
    unique case (read.kind)
      LSU_RD_MASK: begin
        if (read.eg == eg_idx_t'(WORDS_PER_REG - 1)) begin
          next = index_or_data(entry);
        end
      end
      LSU_RD_INDEX: begin
        if (read.eg == entry.index_last_eg) begin
          next.valid = (entry.insn.unit == UNIT_STORE);
          next.kind = LSU_RD_DATA;
          next.eg = entry.first_eg;
          next.field = '0;
        end
      end
      default: begin
        // Walk every field of one EG before the next EG
        if (read.field != entry.insn.nf) begin
          next.eg = read.eg;
          next.field = read.field + 1'b1;
        end else begin
          next.field = '0;
          if (read.eg == entry.last_eg) begin
            next.valid = 1'b0;
          end
        end
      end
    endcase
    return next;
  endfunction

  // EG as sent to the LSU
  function automatic eg_idx_t mem_read_eg(input entry_t entry, input mem_read_t read);
    if (read.kind == LSU_RD_DATA) begin
      return segment_eg(entry.insn, read.field, read.eg);
    end
    return read.eg;
  endfunction

  function automatic word_idx_t mem_read_word(input entry_t entry, input mem_read_t read);
    unique case (read.kind)
      LSU_RD_MASK: return word_idx_t'(read.eg);
      LSU_RD_INDEX: return base_word(entry.insn.vs2.base) + word_idx_t'(read.eg);
      default: return base_word(entry.insn.vd.base) + word_idx_t'(mem_read_eg(entry, read));
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

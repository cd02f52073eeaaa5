// Load-store unit types

package spw_lsu_pkg;

  import spw_pkg::*;
  import spw_if_pkg::*;

  // Instruction queue
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QIDX_W = $clog2(QUEUE_DEPTH);
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [QUEUE_DEPTH-1:0] qmask_t;

  // Byte and block positions relative to the instruction base
  localparam int unsigned BLOCK_OFF_W = $clog2(EG_BYTES);
  localparam int unsigned REL_BYTE_W = 13;
  localparam int unsigned RBLK_W = REL_BYTE_W - BLOCK_OFF_W + 1;
  localparam int unsigned PAGE_BLOCKS = (1 << PAGE_BITS) / EG_BYTES;
  localparam int unsigned PBLK_W = PAGE_BITS - BLOCK_OFF_W;
  localparam int unsigned PBLOCK_W = PADDR_W - BLOCK_OFF_W;
  localparam int unsigned MASK_BITS = 2 * EG_W;
  typedef logic [REL_BYTE_W-1:0] rel_byte_t;
  typedef logic [RBLK_W-1:0] rblk_t;
  typedef logic [PBLK_W-1:0] pblk_t;
  typedef logic [PBLOCK_W-1:0] pblock_t;
  typedef logic [MASK_BITS-1:0] vmask_t;
  typedef logic [EG_BYTES-1:0] eg_be_t;

  // Mask words of masked accesses, shared by the queue entries
  localparam int unsigned MASK_SLOTS = 4;
  typedef logic [$clog2(MASK_SLOTS)-1:0] mslot_t;

  // Page records
  localparam int unsigned LOAD_RECS = 8;
  localparam int unsigned STORE_RECS = 8;
  localparam int unsigned REC_IDX_W = 3;
  typedef logic [REC_IDX_W-1:0] rec_idx_t;

  // Store data buffer, in element groups
  localparam int unsigned STORE_EGS = 16;
  localparam int unsigned SEG_IDX_W = $clog2(STORE_EGS);
  typedef logic [SEG_IDX_W-1:0] seg_idx_t;

  // Raw port credits
  localparam int unsigned RAW_CREDITS = LANE_QUEUE_DEPTH;

  // Static description of one queued memory instruction
  // eew is the data width, which is SEW for indexed accesses, and index_eew the index width.
  typedef struct packed {
    iid_t iid;
    tag_t tag;
    logic is_store;
    logic fof;
    mem_mode_e mode;
    logic elem;
    logic ordered;
    logic [2:0] nf;
    ew_e index_eew;
    xlen_t stride;
    logic masked;
    mslot_t mask_slot;
    logic empty;
    ew_e eew;
    layout_e data_layout;
    layout_e index_layout;
    layout_e mask_layout;
    xlen_t base;
    vl_t vstart;
    vl_t evl;
    rel_byte_t byte_lo;
    rel_byte_t byte_hi;
    rblk_t rblk_lo;
    rblk_t rblk_hi;
    eg_idx_t eg_lo;
    logic [EG_IDX_W:0] eg_end;
  } lsu_entry_t;

  // Translated page of one instruction
  typedef struct packed {
    qidx_t qidx;
    logic skip;
    logic [PPN_W-1:0] ppn;
    pblk_t first_pblk;
    rblk_t first_rblk;
    rblk_t end_rblk;
  } page_rec_t;

  // Translation outcome per queue entry
  // fault_elem is the element (segment) at which an element-wise access ends after a fault.
  typedef struct packed {
    logic  reported;
    logic  done;
    logic  fault;
    rblk_t fault_rblk;
    vl_t   fault_elem;
  } xlate_state_t;

  // One element of a strided, indexed or segment access, from the walker to the load or store
  // pipeline in access order (segment by segment, field by field within a segment). A skip
  // record stands for a masked-off element and makes no AXI access.
  typedef struct packed {
    qidx_t qidx;
    logic skip;
    logic [PADDR_W-1:0] paddr;
    logic [2:0] field;
    vl_t elem;
  } elem_rec_t;

  // Index buffer, one element group per slot
  // A store reads all of its index groups before any data group, so the buffer holds every index
  // group of one access to avoid a deadlock with the store data buffer.
  localparam int unsigned INDEX_SLOTS = MAX_EGS;
  localparam int unsigned INDEX_SLOT_W = $clog2(INDEX_SLOTS);
  typedef logic [INDEX_SLOT_W-1:0] index_slot_t;

  // Element records held per segment until every field is translated
  localparam int unsigned HOLD_DEPTH = 8;

  // One element or field from the element walker to translation
  typedef struct packed {
    vl_t elem;
    logic [2:0] field;
    xlen_t vaddr;
    logic skip;
    logic misaligned;
    logic lookup;
    logic seg_last;
    logic last;
  } walk_item_t;

  // Register data returned for the LSU
  typedef struct packed {
    lsu_rd_kind_e kind;
    logic hit;
    qidx_t qidx;
    eg_idx_t eg;
    seg_idx_t seg;
  } lane_read_t;

  // verilator lint_off UNUSEDSIGNAL
  // The helpers below take whole structs and read only some of their fields

  // Relative block that holds relative byte b of an instruction with block offset off
  function automatic rblk_t rel_block(input logic [BLOCK_OFF_W-1:0] off, input rel_byte_t b);
    logic [REL_BYTE_W:0] sum;
    sum = {1'b0, b} + (REL_BYTE_W + 1)'(off);
    return RBLK_W'(sum >> BLOCK_OFF_W);
  endfunction

  // Relative block just past relative byte b - 1
  function automatic rblk_t rel_block_end(input logic [BLOCK_OFF_W-1:0] off, input rel_byte_t b);
    logic [REL_BYTE_W:0] sum;
    sum = {1'b0, b} + (REL_BYTE_W + 1)'(off) + (REL_BYTE_W + 1)'(EG_BYTES - 1);
    return RBLK_W'(sum >> BLOCK_OFF_W);
  endfunction

  // Effective end of the accessed bytes and blocks after a fault
  function automatic rblk_t end_rblk(input lsu_entry_t ent, input xlate_state_t xs);
    if (xs.fault && (xs.fault_rblk < ent.rblk_hi)) begin
      return (xs.fault_rblk > ent.rblk_lo) ? xs.fault_rblk : ent.rblk_lo;
    end
    return ent.rblk_hi;
  endfunction

  function automatic rel_byte_t end_byte(input lsu_entry_t ent, input xlate_state_t xs);
    logic [REL_BYTE_W+1:0] limit;
    if (!xs.fault) begin
      return ent.byte_hi;
    end
    limit = {xs.fault_rblk, {BLOCK_OFF_W{1'b0}}} - (REL_BYTE_W + 2)'(ent.base[BLOCK_OFF_W-1:0]);
    if (limit[REL_BYTE_W+1] || (limit[REL_BYTE_W:0] < {1'b0, ent.byte_lo})) begin
      return ent.byte_lo;
    end
    if (limit[REL_BYTE_W:0] > {1'b0, ent.byte_hi}) begin
      return ent.byte_hi;
    end
    return limit[REL_BYTE_W-1:0];
  endfunction

  // Mask bits of the elements of one element group
  // Each element width picks its bits with a plain multiplexer over the element groups, which is
  // far smaller than a shifter across the whole mask.
  function automatic logic [EG_BYTES-1:0] eg_mask_bits(input ew_e eew, input rblk_t eg,
                                                       input vmask_t mask);
    logic [EG_BYTES-1:0] bits;
    bits = '0;
    for (int g = 0; g < MAX_EGS; g++) begin
      if (eg == rblk_t'(g)) begin
        unique case (eew)
          EW8: bits = mask[g*EG_BYTES+:EG_BYTES];
          EW16: bits = EG_BYTES'(mask[g*EG_BYTES/2+:EG_BYTES/2]);
          EW32: bits = EG_BYTES'(mask[g*EG_BYTES/4+:EG_BYTES/4]);
          default: bits = EG_BYTES'(mask[g*EG_BYTES/8+:EG_BYTES/8]);
        endcase
      end
    end
    return bits;
  endfunction

  // Byte enables of one element group in memory order
  // Bytes below byte_lo, at or past byte_end and of inactive elements stay disabled.
  function automatic eg_be_t eg_enables(input lsu_entry_t ent, input rel_byte_t byte_end,
                                        input rblk_t eg, input vmask_t mask);
    localparam int unsigned OffW = BLOCK_OFF_W + 1;
    eg_be_t be;
    logic [RBLK_W+BLOCK_OFF_W-1:0] first_byte;
    logic [RBLK_W+BLOCK_OFF_W-1:0] lo;
    logic [RBLK_W+BLOCK_OFF_W-1:0] hi;
    logic [OffW-1:0] lo_off;
    logic [OffW-1:0] hi_off;
    logic [EG_BYTES-1:0] active;

    // Clip the body to the group first, so each byte compares a small offset with a constant
    first_byte = {eg, {BLOCK_OFF_W{1'b0}}};
    lo = (RBLK_W + BLOCK_OFF_W)'(ent.byte_lo);
    hi = (RBLK_W + BLOCK_OFF_W)'(byte_end);
    lo_off = '0;
    if (lo >= first_byte + (RBLK_W + BLOCK_OFF_W)'(EG_BYTES)) begin
      lo_off = OffW'(EG_BYTES);
    end else if (lo > first_byte) begin
      lo_off = OffW'(lo - first_byte);
    end
    hi_off = '0;
    if (hi >= first_byte + (RBLK_W + BLOCK_OFF_W)'(EG_BYTES)) begin
      hi_off = OffW'(EG_BYTES);
    end else if (hi > first_byte) begin
      hi_off = OffW'(hi - first_byte);
    end

    active = eg_mask_bits(ent.eew, eg, mask);
    for (int b = 0; b < EG_BYTES; b++) begin
      be[b] = (OffW'(b) >= lo_off) && (OffW'(b) < hi_off)
          && (!ent.masked || active[BLOCK_OFF_W'(b) >> ent.eew]);
    end
    return be;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage

// LSU translation and reports

module spw_lsu_xlate
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
#(
    parameter type tlb_req_t  = spw_if_pkg::tlb_req_t,
    parameter type tlb_resp_t = spw_if_pkg::tlb_resp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction queue
    input qmask_t ent_valid_i,
    input qmask_t ent_discarded_i,
    input lsu_entry_t [QUEUE_DEPTH-1:0] ent_i,
    input qmask_t alloc_i,
    input vmask_t [MASK_SLOTS-1:0] mask_i,
    input qmask_t mask_ready_i,
    output xlate_state_t [QUEUE_DEPTH-1:0] state_o,
    output qmask_t busy_o,

    // Translation port
    output logic tlb_req_valid_o,
    input logic tlb_req_ready_i,
    output tlb_req_t tlb_req_o,
    input logic tlb_resp_valid_i,
    input tlb_resp_t tlb_resp_i,

    // Page records
    output logic load_rec_push_o,
    output logic store_rec_push_o,
    output page_rec_t rec_o,
    input logic load_rec_free_i,
    input logic store_rec_free_i,

    // Element records
    output logic load_elem_valid_o,
    output logic store_elem_valid_o,
    output elem_rec_t elem_o,
    input logic load_elem_ready_i,
    input logic store_elem_ready_i,

    // Index buffer head
    output qidx_t walk_qidx_o,
    output qmask_t walk_left_o,
    input logic index_valid_i,
    input lane_word_t index_word_i,
    output logic [1:0] index_word_sel_o,
    output logic index_pop_o,

    // Reports
    output logic report_valid_o,
    output mem_report_t report_o
);

  localparam int unsigned ItemDepth = 4;
  localparam int unsigned ElemW = VL_W + 1;
  localparam int unsigned PageByteW = PAGE_BITS + 3;
  localparam int unsigned RecCountW = $clog2(LOAD_RECS + STORE_RECS + 1);
  localparam int unsigned InflightW = $clog2(ItemDepth + 2);

  typedef enum logic [1:0] {
    ITEM_PAGE,
    ITEM_EMPTY,
    ITEM_MISALIGNED,
    ITEM_ELEM
  } item_kind_e;

  // One lookup, one element, or one instruction that needs no lookup
  // The entry fields that the outcome needs travel with the item, so that the outcome starts from
  // flops rather than from the queue multiplexer.
  typedef struct packed {
    qidx_t qidx;
    logic is_store;
    logic masked;
    mslot_t mask_slot;
    item_kind_e kind;
    logic last;
    rblk_t first_rblk;
    rblk_t end_rblk;
    pblk_t first_pblk;
    logic [ElemW-1:0] first_elem;
    logic [ElemW-1:0] end_elem;
    walk_item_t elem;
  } item_t;

  typedef enum logic [1:0] {
    FAULT_NONE,
    FAULT_MISALIGNED,
    FAULT_PAGE,
    FAULT_ACCESS
  } fault_e;

  xlate_state_t [QUEUE_DEPTH-1:0] state_q;
  qmask_t walked_q;
  logic [QUEUE_DEPTH-1:0][InflightW-1:0] inflight_q;

  // ---------------------------------------------------------------------------
  // Page walker
  // ---------------------------------------------------------------------------

  qidx_t walk_qidx_q;
  qidx_t walk_sel_q;
  logic walk_active_q;
  logic walk_elem_q;
  logic [VPN_W-1:0] walk_vpn_q;
  logic [VPN_W-1:0] walk_last_vpn_q;
  logic [1:0] walk_delta_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only some fields of the queue entry and of the end address are used here
  lsu_entry_t walk_ent;
  lsu_entry_t start_ent;
  logic start_valid;
  logic start_special;
  item_kind_e start_kind;
  logic [VADDR_W-1:0] lo_vaddr;
  logic [VADDR_W-1:0] hi_vaddr;
  // verilator lint_on UNUSEDSIGNAL
  logic misaligned;

  logic item_push;
  logic item_pop;
  item_t item_in;
  item_t item_head;
  logic item_full;
  logic item_empty;
  logic resp_pop;
  tlb_resp_t resp_head;
  logic resp_empty;
  logic resp_full;
  logic resp_push;
  logic resp_avail;
  tlb_resp_t resp_stored;

  logic [RecCountW-1:0] load_reserved_q;
  logic [RecCountW-1:0] store_reserved_q;
  logic rec_room;
  logic lookup_issue;
  logic tlb_slot_free;
  logic special_issue;
  logic elem_start;
  logic elem_abort;
  logic elem_busy;
  logic elem_end;
  logic elem_item_valid;
  logic elem_item_ready;
  logic elem_issue;
  walk_item_t elem_item;

  logic signed [RBLK_W+1:0] page_rblk;
  logic signed [RBLK_W+1:0] page_end_rblk;
  logic signed [PageByteW-1:0] page_byte;
  logic [ElemW-1:0] page_elem;
  logic [ElemW-1:0] page_end_elem;

  // Select the walked entry with a copy of the queue index
  // The entry multiplexer loads this copy with thousands of inputs. Keeping it apart from
  // walk_qidx_q keeps that fanout tree off the walker's stall and index pop paths, which use the
  // original. Both registers step together, and synthesis does not merge them because each one
  // increments itself.
  assign start_ent = ent_i[walk_sel_q];
  assign walk_ent = start_ent;
  assign start_valid = !walk_active_q && ent_valid_i[walk_qidx_q] && !walked_q[walk_qidx_q]
      && !ent_discarded_i[walk_qidx_q];

  // Classify an instruction before translation, misalignment first
  assign lo_vaddr = start_ent.base + VADDR_W'(start_ent.byte_lo);
  assign hi_vaddr = start_ent.base + VADDR_W'(start_ent.byte_hi) - VADDR_W'(1);
  assign misaligned = (start_ent.base[2:0] & ((3'(1) << start_ent.eew) - 3'(1))) != '0;

  always_comb begin
    start_special = 1'b1;
    start_kind = ITEM_PAGE;
    if (start_ent.empty) begin
      start_kind = ITEM_EMPTY;
    end else if (start_ent.elem) begin
      start_special = 1'b0;
    end else if (misaligned) begin
      start_kind = ITEM_MISALIGNED;
    end else begin
      start_special = 1'b0;
    end
  end

  // Block and element range of the page being looked up
  assign page_rblk = $signed(
      {2'b00, walk_delta_q, {PBLK_W{1'b0}}}
  ) - $signed(
      {4'b0000, walk_ent.base[PAGE_BITS-1:BLOCK_OFF_W]}
  );
  assign page_end_rblk = page_rblk + (RBLK_W + 2)'(PAGE_BLOCKS);
  assign page_byte = $signed(
      {walk_delta_q, {PAGE_BITS{1'b0}}}
  ) - $signed(
      {1'b0, 2'b00, walk_ent.base[PAGE_BITS-1:0]}
  );

  always_comb begin
    logic [PageByteW-1:0] next_byte;
    page_elem = ElemW'(walk_ent.vstart);
    if (!page_byte[PageByteW-1] && (ElemW'(page_byte >>> walk_ent.eew) > page_elem)) begin
      page_elem = ElemW'(page_byte >>> walk_ent.eew);
    end
    next_byte = page_byte + PageByteW'(1 << PAGE_BITS);
    page_end_elem = ElemW'(walk_ent.evl);
    if ((next_byte >> walk_ent.eew) < PageByteW'(page_end_elem)) begin
      page_end_elem = ElemW'(next_byte >> walk_ent.eew);
    end
  end

  assign tlb_slot_free = !tlb_req_valid_o || tlb_req_ready_i;
  assign rec_room = walk_ent.is_store ? (32'(store_reserved_q) < STORE_RECS)
                                      : (32'(load_reserved_q) < LOAD_RECS);
  assign lookup_issue = walk_active_q && !walk_elem_q && !ent_discarded_i[walk_qidx_q]
      && tlb_slot_free && !item_full && rec_room;
  assign special_issue = start_valid && start_special && !item_full;
  assign item_push = lookup_issue || special_issue || elem_issue;

  // Element-wise accesses go through the element walker, one field per item
  assign elem_start = start_valid && !start_special && start_ent.elem;
  assign elem_abort = ent_discarded_i[walk_qidx_q] || state_q[walk_qidx_q].fault;
  assign elem_item_ready = !item_full && (tlb_slot_free || !elem_item.lookup);
  assign elem_issue = elem_item_valid && elem_item_ready;

  spw_lsu_walk u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(elem_start),
      .ent_i(walk_ent),
      .abort_i(elem_abort),
      .mask_i(mask_i[walk_ent.mask_slot]),
      .mask_ready_i(mask_ready_i[walk_qidx_q]),
      .busy_o(elem_busy),
      .end_o(elem_end),
      .index_valid_i(index_valid_i),
      .index_word_i(index_word_i),
      .index_word_sel_o(index_word_sel_o),
      .index_pop_o(index_pop_o),
      .item_valid_o(elem_item_valid),
      .item_ready_i(elem_item_ready),
      .item_o(elem_item)
  );

  assign walk_qidx_o = walk_qidx_q;

  always_comb begin
    item_in = '0;
    item_in.qidx = walk_qidx_q;
    item_in.is_store = walk_ent.is_store;
    item_in.masked = walk_ent.masked;
    item_in.mask_slot = walk_ent.mask_slot;
    if (elem_issue) begin
      item_in.kind = ITEM_ELEM;
      item_in.last = elem_item.last;
      item_in.first_rblk = walk_ent.rblk_lo;
      item_in.end_rblk = walk_ent.rblk_lo;
      item_in.first_elem = ElemW'(elem_item.elem);
      item_in.end_elem = ElemW'(elem_item.elem) + ElemW'(1);
      item_in.elem = elem_item;
    end else if (special_issue) begin
      item_in.kind = start_kind;
      item_in.last = 1'b1;
      item_in.first_rblk = start_ent.rblk_lo;
      item_in.end_rblk = start_ent.rblk_lo;
      item_in.first_elem = ElemW'(start_ent.vstart);
      item_in.end_elem = ElemW'(start_ent.evl);
    end else begin
      item_in.kind = ITEM_PAGE;
      item_in.last = (walk_vpn_q == walk_last_vpn_q);
      item_in.first_rblk = walk_ent.rblk_lo;
      if (page_rblk > $signed({2'b00, walk_ent.rblk_lo})) begin
        item_in.first_rblk = RBLK_W'(page_rblk);
      end
      item_in.end_rblk = walk_ent.rblk_hi;
      if (page_end_rblk < $signed({2'b00, walk_ent.rblk_hi})) begin
        item_in.end_rblk = RBLK_W'(page_end_rblk);
      end
      item_in.first_pblk = PBLK_W'(item_in.first_rblk + RBLK_W'(walk_ent.base[PAGE_BITS-1:BLOCK_OFF_W]));
      item_in.first_elem = page_elem;
      item_in.end_elem = page_end_elem;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_qidx_q <= '0;
      walk_sel_q <= '0;
      walk_active_q <= 1'b0;
      walk_elem_q <= 1'b0;
      walk_vpn_q <= '0;
      walk_last_vpn_q <= '0;
      walk_delta_q <= '0;
      tlb_req_valid_o <= 1'b0;
      tlb_req_o <= '0;
    end else begin
      if (tlb_req_ready_i) begin
        tlb_req_valid_o <= 1'b0;
      end

      // Start the next instruction in program order
      if (!walk_active_q && ent_valid_i[walk_qidx_q] && !walked_q[walk_qidx_q]) begin
        if (ent_discarded_i[walk_qidx_q]) begin
          walk_qidx_q <= walk_qidx_q + 1'b1;
          walk_sel_q  <= walk_sel_q + 1'b1;
        end else if (special_issue) begin
          walk_qidx_q <= walk_qidx_q + 1'b1;
          walk_sel_q  <= walk_sel_q + 1'b1;
        end else if (!start_special) begin
          walk_active_q <= 1'b1;
          walk_elem_q <= start_ent.elem;
          walk_vpn_q <= lo_vaddr[VADDR_W-1:PAGE_BITS];
          walk_last_vpn_q <= hi_vaddr[VADDR_W-1:PAGE_BITS];
          walk_delta_q <= {1'b0, lo_vaddr[PAGE_BITS] ^ start_ent.base[PAGE_BITS]};
        end
      end

      // Drop the rest of a discarded instruction's pages
      if (walk_active_q && walk_elem_q) begin
        if (elem_end) begin
          walk_active_q <= 1'b0;
          walk_elem_q <= 1'b0;
          walk_qidx_q <= walk_qidx_q + 1'b1;
          walk_sel_q <= walk_sel_q + 1'b1;
        end
        if (elem_issue && elem_item.lookup) begin
          tlb_req_valid_o <= 1'b1;
          tlb_req_o <= '0;
          tlb_req_o.vpn <= elem_item.vaddr[VADDR_W-1:PAGE_BITS];
          tlb_req_o.is_store <= walk_ent.is_store;
        end
      end else if (walk_active_q && ent_discarded_i[walk_qidx_q]) begin
        walk_active_q <= 1'b0;
        walk_qidx_q <= walk_qidx_q + 1'b1;
        walk_sel_q <= walk_sel_q + 1'b1;
      end else if (lookup_issue) begin
        tlb_req_valid_o <= 1'b1;
        tlb_req_o <= '0;
        tlb_req_o.vpn <= walk_vpn_q;
        tlb_req_o.is_store <= walk_ent.is_store;
        walk_vpn_q <= walk_vpn_q + 1'b1;
        walk_delta_q <= walk_delta_q + 1'b1;
        if (item_in.last) begin
          walk_active_q <= 1'b0;
          walk_qidx_q <= walk_qidx_q + 1'b1;
          walk_sel_q <= walk_sel_q + 1'b1;
        end
      end
    end
  end

  // Items and responses wait side by side until both are present
  spw_fifo #(
      .data_t(item_t),
      .Depth (ItemDepth)
  ) u_items (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (item_push),
      .data_i (item_in),
      .full_o (item_full),
      .pop_i  (item_pop),
      .data_o (item_head),
      .empty_o(item_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Use a response in the cycle it arrives when none is buffered, to save a cycle per lookup
  assign resp_avail = !resp_empty || tlb_resp_valid_i;
  assign resp_head  = resp_empty ? tlb_resp_i : resp_stored;
  assign resp_push  = tlb_resp_valid_i && !(resp_empty && resp_pop);

  spw_fifo #(
      .data_t(tlb_resp_t),
      .Depth (ItemDepth)
  ) u_responses (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (resp_push),
      .data_i (tlb_resp_i),
      .full_o (resp_full),
      .pop_i  (resp_pop && !resp_empty),
      .data_o (resp_stored),
      .empty_o(resp_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Outcome of each item
  // ---------------------------------------------------------------------------

  logic head_needs_mask;
  logic head_faulty;
  logic r2_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The mask slot is read at the head only
  item_t r2_item_q;
  // verilator lint_on UNUSEDSIGNAL
  tlb_resp_t r2_resp_q;
  logic r2_found_q;
  logic [ElemW-1:0] r2_found_elem_q;
  logic r2_drop;
  fault_e r2_fault;
  logic [ElemW-1:0] r2_elem;
  logic r2_any_active;
  logic r2_trap;
  logic r2_report;
  logic r2_push;

  logic head_needs_resp;
  logic hold_room;
  logic hold_empty;
  logic r2_elem_pending;
  tlb_resp_t last_resp_q;

  assign head_needs_resp = (item_head.kind == ITEM_PAGE)
      || ((item_head.kind == ITEM_ELEM) && item_head.elem.lookup);
  assign head_faulty = (item_head.kind == ITEM_MISALIGNED)
      || ((item_head.kind == ITEM_PAGE) && resp_avail && (resp_head.fault != TLB_OK));
  assign head_needs_mask = item_head.masked && head_faulty
      && !mask_ready_i[item_head.qidx] && !ent_discarded_i[item_head.qidx];
  // A page record waits until every older element record has left, so that each pipeline sees
  // its records in program order.
  assign item_pop = !item_empty && (!head_needs_resp || resp_avail) && !head_needs_mask
      && ((item_head.kind != ITEM_ELEM) || hold_room)
      && ((item_head.kind != ITEM_PAGE) || (hold_empty && !r2_elem_pending));
  assign resp_pop = item_pop && head_needs_resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= item_pop;
    end
  end

  // First active element of the faulting range, since masked-off elements never fault
  // The search looks for the first active element at or above first_elem in two levels, one
  // 32-bit chunk of the mask at a time, and compares the result with end_elem in the next stage.
  // This avoids two shifters and a priority encoder across all 512 mask bits. It runs on the head
  // item, because a mask that the outcome needs is complete before the item is popped.
  localparam int unsigned ChunkW = 32;
  localparam int unsigned Chunks = MASK_BITS / ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned ChunkOffW = $clog2(ChunkW);

  vmask_t head_mask;
  logic head_found;
  logic [ElemW-1:0] head_found_elem;
  assign head_mask = mask_i[item_head.mask_slot];

  always_comb begin
    logic [ChunkIdxW-1:0] first_chunk;
    logic [ChunkW-1:0] first_bits;
    logic [Chunks-1:0] chunk_any;
    logic [ChunkIdxW-1:0] found_chunk;
    logic [ChunkW-1:0] found_bits;

    first_chunk = item_head.first_elem[ChunkOffW+:ChunkIdxW];
    first_bits  = '0;
    for (int c = 0; c < Chunks; c++) begin
      chunk_any[c] = |head_mask[c*ChunkW+:ChunkW];
      if (first_chunk == ChunkIdxW'(c)) begin
        first_bits = head_mask[c*ChunkW+:ChunkW];
      end
    end
    first_bits  = first_bits & ({ChunkW{1'b1}} << item_head.first_elem[ChunkOffW-1:0]);

    // Take the chunk of first_elem if it has an active element, else the next chunk with one
    head_found  = (first_bits != '0) && (item_head.first_elem < ElemW'(MASK_BITS));
    found_chunk = first_chunk;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (!(first_bits != '0) && chunk_any[c] && (ChunkIdxW'(c) > first_chunk)
          && (item_head.first_elem < ElemW'(MASK_BITS))) begin
        head_found  = 1'b1;
        found_chunk = ChunkIdxW'(c);
      end
    end
    found_bits = first_bits;
    if (found_chunk != first_chunk) begin
      for (int c = 0; c < Chunks; c++) begin
        if (found_chunk == ChunkIdxW'(c)) begin
          found_bits = head_mask[c*ChunkW+:ChunkW];
        end
      end
    end

    head_found_elem = '0;
    for (int i = ChunkW - 1; i >= 0; i--) begin
      if (found_bits[i]) begin
        head_found_elem = ElemW'({found_chunk, ChunkOffW'(i)});
      end
    end
  end

  // Elements on the page of the previous lookup reuse its response
  always_ff @(posedge clk_i) begin
    if (item_pop) begin
      r2_item_q <= item_head;
      r2_resp_q <= head_needs_resp ? resp_head : last_resp_q;
      r2_found_q <= head_found;
      r2_found_elem_q <= head_found_elem;
    end
    if (resp_pop) begin
      last_resp_q <= resp_head;
    end
  end

  always_comb begin
    r2_fault = FAULT_NONE;
    unique case (r2_item_q.kind)
      ITEM_MISALIGNED: r2_fault = FAULT_MISALIGNED;
      ITEM_ELEM: begin
        if (r2_item_q.elem.misaligned) begin
          r2_fault = FAULT_MISALIGNED;
        end else if (r2_item_q.elem.skip) begin
          r2_fault = FAULT_NONE;
        end else if (r2_resp_q.fault == TLB_PAGE_FAULT) begin
          r2_fault = FAULT_PAGE;
        end else if (r2_resp_q.fault != TLB_OK) begin
          r2_fault = FAULT_ACCESS;
        end
      end
      ITEM_PAGE: begin
        if (r2_resp_q.fault == TLB_PAGE_FAULT) begin
          r2_fault = FAULT_PAGE;
        end else if (r2_resp_q.fault != TLB_OK) begin
          r2_fault = FAULT_ACCESS;
        end
      end
      default: r2_fault = FAULT_NONE;
    endcase
  end

  // Active element of the item
  always_comb begin
    if (r2_item_q.kind == ITEM_ELEM) begin
      r2_any_active = !r2_item_q.elem.skip;
      r2_elem = ElemW'(r2_item_q.elem.elem);
    end else if (r2_item_q.masked) begin
      r2_any_active = r2_found_q && (r2_found_elem_q < r2_item_q.end_elem);
      r2_elem = r2_found_elem_q;
    end else begin
      r2_any_active = r2_item_q.first_elem < r2_item_q.end_elem;
      r2_elem = r2_item_q.first_elem;
    end
  end

  // Items of discarded or already faulted instructions end silently
  assign r2_drop   = ent_discarded_i[r2_item_q.qidx] || state_q[r2_item_q.qidx].fault;
  assign r2_trap   = r2_valid_q && !r2_drop && (r2_fault != FAULT_NONE) && r2_any_active;
  assign r2_report = r2_valid_q && !r2_drop && (r2_trap || r2_item_q.last);
  assign r2_push   = r2_valid_q && !r2_drop && (r2_item_q.kind == ITEM_PAGE) && !r2_trap;

  // Element records wait in the hold until every field of their segment is clean
  logic hold_push;
  logic hold_commit;
  logic hold_rollback;
  logic hold_valid;
  logic hold_is_store;
  logic hold_pop;
  logic hold_drop;
  elem_rec_t hold_rec;
  elem_rec_t hold_head;
  qmask_t hold_busy;

  assign r2_elem_pending = r2_valid_q && (r2_item_q.kind == ITEM_ELEM);
  assign hold_push = r2_valid_q && !r2_drop && (r2_item_q.kind == ITEM_ELEM) && !r2_trap;
  assign hold_commit = hold_push && r2_item_q.elem.seg_last;
  assign hold_rollback = r2_valid_q && !r2_drop && (r2_item_q.kind == ITEM_ELEM) && r2_trap;

  always_comb begin
    hold_rec.qidx  = r2_item_q.qidx;
    hold_rec.skip  = r2_item_q.elem.skip;
    hold_rec.paddr = {r2_resp_q.ppn, r2_item_q.elem.vaddr[PAGE_BITS-1:0]};
    hold_rec.field = r2_item_q.elem.field;
    hold_rec.elem  = r2_item_q.elem.elem;
  end

  spw_lsu_elem_hold u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(hold_push),
      .rec_i(hold_rec),
      .is_store_i(r2_item_q.is_store),
      .commit_i(hold_commit),
      .rollback_i(hold_rollback),
      .discarded_i(ent_discarded_i),
      .pending_i(r2_elem_pending),
      .room_o(hold_room),
      .head_valid_o(hold_valid),
      .head_o(hold_head),
      .head_is_store_o(hold_is_store),
      .pop_i(hold_pop),
      .empty_o(hold_empty),
      .busy_o(hold_busy)
  );

  // Records of a discarded instruction leave without a handshake, unless one is already
  // offered, which stays until taken so that the valid never falls under a waiting record
  logic offer_q;

  assign hold_drop = hold_valid && ent_discarded_i[hold_head.qidx] && !offer_q;
  assign load_elem_valid_o = hold_valid && !hold_drop && !hold_is_store;
  assign store_elem_valid_o = hold_valid && !hold_drop && hold_is_store;
  assign elem_o = hold_head;
  assign hold_pop = hold_drop || (load_elem_valid_o && load_elem_ready_i)
      || (store_elem_valid_o && store_elem_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= (load_elem_valid_o && !load_elem_ready_i)
          || (store_elem_valid_o && !store_elem_ready_i);
    end
  end

  always_comb begin
    rec_o.qidx = r2_item_q.qidx;
    rec_o.skip = (r2_fault != FAULT_NONE);
    rec_o.ppn = r2_resp_q.ppn;
    rec_o.first_pblk = r2_item_q.first_pblk;
    rec_o.first_rblk = r2_item_q.first_rblk;
    rec_o.end_rblk = r2_item_q.end_rblk;
  end
  assign load_rec_push_o  = r2_push && !r2_item_q.is_store;
  assign store_rec_push_o = r2_push && r2_item_q.is_store;

  // Record reservations cover every lookup in flight and every stored record
  logic load_release;
  logic store_release;
  assign load_release = r2_valid_q && (r2_item_q.kind == ITEM_PAGE) && !r2_push
      && !r2_item_q.is_store;
  assign store_release = r2_valid_q && (r2_item_q.kind == ITEM_PAGE) && !r2_push
      && r2_item_q.is_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_reserved_q  <= '0;
      store_reserved_q <= '0;
    end else begin
      load_reserved_q <= load_reserved_q + RecCountW'(lookup_issue && !walk_ent.is_store)
          - RecCountW'(load_release) - RecCountW'(load_rec_free_i);
      store_reserved_q <= store_reserved_q + RecCountW'(lookup_issue && walk_ent.is_store)
          - RecCountW'(store_release) - RecCountW'(store_rec_free_i);
    end
  end

  logic   r3_valid_q;
  logic   r3_trap_q;
  fault_e r3_fault_q;
  qidx_t  r3_qidx_q;

  // Per-entry state
  // An element-wise access is done once its last record has left the hold.
  qmask_t elem_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      walked_q <= '0;
      inflight_q <= '0;
      elem_end_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        logic push_here;
        logic pop_here;
        push_here = item_push && (item_in.qidx == qidx_t'(q));
        pop_here  = r2_valid_q && (r2_item_q.qidx == qidx_t'(q));
        inflight_q[q] <= inflight_q[q] + InflightW'(push_here) - InflightW'(pop_here);
        if (alloc_i[q]) begin
          state_q[q] <= '0;
          walked_q[q] <= 1'b0;
          elem_end_q[q] <= 1'b0;
        end else begin
          if (!walk_active_q && (walk_qidx_q == qidx_t'(q)) && ent_valid_i[q] && !walked_q[q]
              && (ent_discarded_i[q] || special_issue || !start_special)) begin
            walked_q[q] <= 1'b1;
          end
          if (pop_here && r2_report && (r2_item_q.kind == ITEM_ELEM)) begin
            elem_end_q[q] <= 1'b1;
          end else if (pop_here && r2_report) begin
            state_q[q].done <= 1'b1;
          end
          if (elem_end_q[q] && !hold_busy[q]) begin
            state_q[q].done <= 1'b1;
          end
          if (r3_valid_q && (r3_qidx_q == qidx_t'(q))) begin
            state_q[q].reported <= 1'b1;
          end
          // A misaligned access without active elements touches nothing, like a trap
          if (pop_here && !r2_drop && (r2_trap || (r2_item_q.kind == ITEM_MISALIGNED))) begin
            state_q[q].fault <= 1'b1;
            state_q[q].fault_rblk <= r2_item_q.first_rblk;
            state_q[q].fault_elem <= vl_t'(r2_elem);
          end
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_o[q] = (inflight_q[q] != '0) || (walk_active_q && (walk_qidx_q == qidx_t'(q)))
          || (ent_valid_i[q] && !walked_q[q]) || hold_busy[q]
          || (elem_end_q[q] && !state_q[q].done);
      walk_left_o[q] = walked_q[q] && !(walk_active_q && (walk_qidx_q == qidx_t'(q)));
    end
  end

  assign state_o = state_q;

  // ---------------------------------------------------------------------------
  // Report stage
  // ---------------------------------------------------------------------------

  logic [ElemW-1:0] r3_elem_q;
  logic r3_elem_kind_q;
  xlen_t r3_vaddr_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only some fields of the queue entry are used here
  lsu_entry_t r3_ent_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_valid_q <= 1'b0;
      r3_trap_q <= 1'b0;
      r3_fault_q <= FAULT_NONE;
      r3_qidx_q <= '0;
      r3_elem_q <= '0;
      r3_elem_kind_q <= 1'b0;
      r3_vaddr_q <= '0;
    end else begin
      r3_valid_q <= r2_report;
      if (r2_report) begin
        r3_trap_q <= r2_trap;
        r3_fault_q <= r2_fault;
        r3_qidx_q <= r2_item_q.qidx;
        r3_elem_q <= r2_elem;
        r3_elem_kind_q <= (r2_item_q.kind == ITEM_ELEM);
        r3_vaddr_q <= r2_item_q.elem.vaddr;
      end
    end
  end

  // Copy the entry of a reported item, so that the report starts from flops
  always_ff @(posedge clk_i) begin
    if (r2_report) begin
      r3_ent_q <= ent_i[r2_item_q.qidx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_o <= 1'b0;
      report_o <= '0;
    end else begin
      report_valid_o <= r3_valid_q;
      if (r3_valid_q) begin
        report_o.iid <= r3_ent_q.iid;
        report_o.trap <= r3_trap_q;
        report_o.cause <= '0;
        report_o.tval <= '0;
        report_o.vstart <= '0;
        report_o.trim <= r3_ent_q.fof;
        report_o.new_vl <= '0;
        if (r3_trap_q) begin
          report_o.tval   <= r3_elem_kind_q ? r3_vaddr_q
                                            : r3_ent_q.base + (XLEN'(r3_elem_q) << r3_ent_q.eew);
          report_o.vstart <= vl_t'(r3_elem_q);
          unique case (r3_fault_q)
            FAULT_MISALIGNED:
            report_o.cause <= r3_ent_q.is_store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
            FAULT_PAGE:
            report_o.cause <= r3_ent_q.is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
            default: report_o.cause <= r3_ent_q.is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
          endcase
        end
      end
    end
  end

`ifndef SYNTHESIS
  walk_select_copy_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_sel_q == walk_qidx_q);

  tlb_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tlb_req_valid_o && !tlb_req_ready_i |=> tlb_req_valid_o && $stable(
      tlb_req_o
  ));
  response_buffer_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_push |-> !resp_full || (resp_pop && !resp_empty));
  response_has_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_pop |-> resp_avail);
  element_walk_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_busy |-> walk_active_q && walk_elem_q);
  records_held_while_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_elem_valid_o && !load_elem_ready_i |=> load_elem_valid_o && $stable(
      elem_o
  ));
  store_records_held_while_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_elem_valid_o && !store_elem_ready_i |=> store_elem_valid_o && $stable(
      elem_o
  ));
  records_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(load_reserved_q) <= LOAD_RECS && 32'(store_reserved_q) <= STORE_RECS);
`endif

endmodule

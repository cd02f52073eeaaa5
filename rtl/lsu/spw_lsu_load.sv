// LSU load pipeline

module spw_lsu_load
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction queue
    input qidx_t head_i,
    input qmask_t ent_valid_i,
    input qmask_t ent_discarded_i,
    input lsu_entry_t [QUEUE_DEPTH-1:0] ent_i,
    input qmask_t alloc_i,
    input xlate_state_t [QUEUE_DEPTH-1:0] xstate_i,
    input vmask_t [MASK_SLOTS-1:0] mask_i,
    input qmask_t mask_ready_i,
    output qmask_t done_o,
    output qmask_t busy_o,

    // Page and element records
    input logic rec_push_i,
    input logic elem_valid_i,
    input elem_rec_t elem_i,
    input qmask_t order_hold_i,
    output logic elem_ready_o,
    input page_rec_t rec_i,
    output logic rec_free_o,
    output logic [LOAD_RECS-1:0] rec_valid_o,
    output page_rec_t [LOAD_RECS-1:0] rec_o,
    input logic [STORE_RECS-1:0] store_rec_valid_i,
    input page_rec_t [STORE_RECS-1:0] store_rec_i,

    // AXI read channels
    output logic ar_valid_o,
    output axi_ax_t ar_o,
    input logic ar_ready_i,
    input logic r_valid_i,
    input axi_r_t r_i,

    // Lane writes
    input logic new_load_i,
    input iid_t new_iid_i,
    output ldw_count_t [WINDOW_DEPTH-1:0] ldw_count_o,
    input logic ldw_valid_i,
    output logic ldw_ready_o,
    input ldw_grant_t ldw_i,
    output logic lane_wr_valid_o,
    output raw_wr_t [NUM_LANES-1:0] lane_wr_o,
    input logic [NUM_LANES-1:0] write_done_i,

    // Errors and status
    output logic err_valid_o,
    output err_record_t err_o,
    output logic idle_o
);

  localparam int unsigned Slots = Cfg.read_slots;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(EG_BYTES));

  localparam int unsigned Entries = 8;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [$clog2(Entries)-1:0] entry_idx_t;

  // Age order inside the instruction queue
  function automatic logic older(input qidx_t a, input qidx_t b, input qidx_t head);
    return (a - head) < (b - head);
  endfunction

  // ---------------------------------------------------------------------------
  // Page records
  // ---------------------------------------------------------------------------

  page_rec_t [LOAD_RECS-1:0] rec_q;
  logic [LOAD_RECS-1:0] rec_valid_q;
  logic [LOAD_RECS-1:0] rec_alloc_done_q;
  logic [LOAD_RECS-1:0][SlotCountW-1:0] rec_pending_q;
  rec_idx_t rec_tail_q;
  rec_idx_t rec_alloc_q;
  rec_idx_t rec_head_q;
  rblk_t alloc_rblk_q;

  // ---------------------------------------------------------------------------
  // Read slots, a ring allocated in program order
  // ---------------------------------------------------------------------------

  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_sent_q;
  logic [Slots-1:0] slot_back_q;
  logic [Slots-1:0] slot_bad_q;
  qidx_t [Slots-1:0] slot_qidx_q;
  rblk_t [Slots-1:0] slot_rblk_q;
  pblock_t [Slots-1:0] slot_block_q;
  rec_idx_t [Slots-1:0] slot_rec_q;
  logic [Slots-1:0] slot_elem_q;
  slot_t slot_tail_q;
  slot_t slot_send_q;
  slot_t slot_head_q;
  logic [SlotCountW-1:0] slot_count_q;
  logic [SlotCountW-1:0] unsent_count_q;

  // Per-entry progress
  logic [QUEUE_DEPTH-1:0][RBLK_W-1:0] alloc_count_q;
  slot_t [QUEUE_DEPTH-1:0] first_slot_q;
  logic [QUEUE_DEPTH-1:0][EG_IDX_W:0] eg_next_q;

  // Element record register
  logic elem_valid_q;
  elem_rec_t elem_q;

  // Allocation
  page_rec_t arec;
  logic alloc_active;
  logic alloc_stop;
  logic alloc_fire;
  logic alloc_last;
  logic slot_free;
  logic page_first;
  slot_t alloc_slot;
  pblk_t alloc_pblk;

  assign arec = rec_q[rec_alloc_q];
  assign alloc_active = rec_valid_q[rec_alloc_q] && !rec_alloc_done_q[rec_alloc_q];
  assign page_first = !elem_valid_q || older(arec.qidx, elem_q.qidx, head_i);
  assign alloc_stop = alloc_active && ent_discarded_i[arec.qidx];
  assign slot_free = 32'(slot_count_q) < Slots;
  assign alloc_fire = alloc_active && !alloc_stop && page_first && slot_free;
  assign alloc_last = (alloc_rblk_q + 1'b1) >= arec.end_rblk;
  assign alloc_slot = slot_tail_q;
  assign alloc_pblk = arec.first_pblk + PBLK_W'(alloc_rblk_q - arec.first_rblk);

  // Place element records in program order with the page blocks
  // A record goes to its row of the assembly buffer, and a record that is not a skip also takes
  // the next read slot.
  ew_e elem_eew;
  logic [2:0] elem_nf;
  rel_byte_t elem_byte;
  eg_idx_t elem_eg;
  logic [BLOCK_OFF_W-1:0] elem_pos;
  logic [BLOCK_OFF_W-1:0] elem_rotate;
  logic elem_drop;
  logic elem_turn;
  logic elem_room;
  logic elem_take;
  logic elem_read;
  logic elem_fire;
  logic slot_alloc;
  qidx_t slot_alloc_qidx;

  assign elem_eew = ent_i[elem_q.qidx].eew;
  assign elem_nf = ent_i[elem_q.qidx].nf;
  assign elem_byte = rel_byte_t'(elem_q.elem) << elem_eew;
  assign elem_eg = eg_idx_t'(elem_byte >> BLOCK_OFF_W);
  assign elem_pos = elem_byte[BLOCK_OFF_W-1:0];
  assign elem_rotate = elem_q.paddr[BLOCK_OFF_W-1:0] - elem_pos;
  assign elem_drop = elem_valid_q && ent_discarded_i[elem_q.qidx];
  assign elem_turn = elem_valid_q && !(alloc_active && older(arec.qidx, elem_q.qidx, head_i));
  assign elem_take = elem_turn && !elem_drop && elem_room && (elem_q.skip || slot_free);
  assign elem_read = elem_take && !elem_q.skip;
  assign elem_fire = elem_drop || elem_take;
  assign elem_ready_o = !elem_valid_q || elem_fire;

  assign slot_alloc = alloc_fire || elem_read;
  assign slot_alloc_qidx = alloc_fire ? arec.qidx : elem_q.qidx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_valid_q <= 1'b0;
    end else if (elem_ready_o) begin
      elem_valid_q <= elem_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (elem_ready_o && elem_valid_i) begin
      elem_q <= elem_i;
    end
  end

  // Read issue
  logic [SlotCountW-1:0] outstanding_q;
  logic send_pending;
  logic send_drop;
  logic send_store_wait;
  logic send_read_wait;
  logic send_hold;
  logic send_order_wait;
  logic send_fire;
  logic ar_free;
  pblock_t send_block;
  qidx_t send_qidx;

  // Count the slots the send stage has still to reach. A dropped slot keeps its sent bit clear,
  // so in a full ring it would otherwise be taken again and the send position would pass the tail.
  assign send_pending = (unsent_count_q != '0) && slot_valid_q[slot_send_q]
      && !slot_sent_q[slot_send_q];
  assign send_qidx = slot_qidx_q[slot_send_q];
  assign send_block = slot_block_q[slot_send_q];
  assign send_drop = send_pending && (slot_back_q[slot_send_q] || ent_discarded_i[send_qidx]);
  assign ar_free = !ar_valid_o || ar_ready_i;

  // Wait for older overlapping stores until their write responses are in
  // Only the low page bits are compared, so a store in a page that differs above them may also
  // hold the read, which costs time but never order.
  localparam int unsigned OrderPageBits = 12;

  always_comb begin
    send_store_wait = 1'b0;
    for (int r = 0; r < STORE_RECS; r++) begin
      logic [PBLK_W:0] first;
      logic [PBLK_W:0] last;
      first = {1'b0, store_rec_i[r].first_pblk};
      last  = first + (PBLK_W + 1)'(store_rec_i[r].end_rblk - store_rec_i[r].first_rblk);
      if (store_rec_valid_i[r] && !store_rec_i[r].skip && older(
              store_rec_i[r].qidx, send_qidx, head_i
          ) && (store_rec_i[r].ppn[OrderPageBits-1:0] == send_block[PBLK_W+:OrderPageBits]) &&
              ({1'b0, send_block[PBLK_W-1:0]} >= first) &&
              ({1'b0, send_block[PBLK_W-1:0]} < last)) begin
        send_store_wait = 1'b1;
      end
    end
  end

  // Keep same-block reads of different loads in order, as AXI may reorder across IDs
  // Elements of one load may share a block and need no order among themselves. Only the low
  // block bits are compared to keep the 32-slot check small, so reads of blocks that differ
  // only above them also wait, which costs time but never order.
  localparam int unsigned OrderBits = 12;

  always_comb begin
    send_read_wait = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_valid_q[s] && slot_sent_q[s] && !slot_back_q[s] && (slot_qidx_q[s] != send_qidx)
          && (slot_block_q[s][OrderBits-1:0] == send_block[OrderBits-1:0])) begin
        send_read_wait = 1'b1;
      end
    end
  end

  // Send an ordered element only when no read is in flight
  assign send_order_wait = slot_elem_q[slot_send_q] && ent_i[send_qidx].ordered
      && (ar_valid_o || (outstanding_q != '0));
  assign send_hold = order_hold_i[send_qidx];

  assign send_fire = send_pending && !send_drop && !send_store_wait && !send_read_wait
      && !send_hold && !send_order_wait && ar_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
      ar_o <= '0;
    end else begin
      if (ar_ready_i) begin
        ar_valid_o <= 1'b0;
      end
      if (send_fire) begin
        ar_valid_o <= 1'b1;
        ar_o <= '0;
        ar_o.id <= AXI_ID_W'(slot_send_q);
        ar_o.addr <= {send_block, {BLOCK_OFF_W{1'b0}}};
        ar_o.size <= BeatSize;
        ar_o.burst <= AXI_BURST_INCR;
        ar_o.cache <= 4'b0011;
      end
    end
  end

  // Read data
  slot_t r_slot;
  logic  r_error;
  assign r_slot  = slot_t'(r_i.id);
  assign r_error = r_i.resp[1];

  // Slot release
  // A slot is freed in the cycle its last grant is taken, one cycle before its buffer entry and
  // bad mark are read. Its next read is allocated a cycle later at the earliest and sent from the
  // AR register a cycle after that, and AXI returns a beat only after its AR handshake, so the new
  // beat lands at least three cycles after the buffer read at any memory latency.
  logic  free_fire;
  logic  free_granted;
  qidx_t free_qidx;
  logic  grant_hit;
  qidx_t grant_qidx;
  logic  grant_fire;
  assign free_qidx = slot_qidx_q[slot_head_q];
  assign free_granted = grant_fire && grant_hit && (grant_qidx == free_qidx)
      && (slot_rblk_q[slot_head_q] <= rblk_t'(ldw_i.eg));
  assign free_fire = (slot_count_q != '0) && slot_back_q[slot_head_q]
      && (slot_elem_q[slot_head_q] || ent_discarded_i[free_qidx] || done_o[free_qidx]
          || free_granted
          || ((RBLK_W + 1)'(slot_rblk_q[slot_head_q]) < (RBLK_W + 1)'(eg_next_q[free_qidx])));

  // Record release
  logic rec_retire;
  assign rec_retire = rec_valid_q[rec_head_q] && rec_alloc_done_q[rec_head_q]
      && (rec_pending_q[rec_head_q] == '0);
  assign rec_free_o = rec_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_alloc_done_q <= '0;
      rec_pending_q <= '0;
      rec_tail_q <= '0;
      rec_alloc_q <= '0;
      rec_head_q <= '0;
      alloc_rblk_q <= '0;
      slot_valid_q <= '0;
      slot_sent_q <= '0;
      slot_back_q <= '0;
      slot_bad_q <= '0;
      slot_elem_q <= '0;
      slot_tail_q <= '0;
      slot_send_q <= '0;
      slot_head_q <= '0;
      slot_count_q <= '0;
      unsent_count_q <= '0;
      alloc_count_q <= '0;
      first_slot_q <= '0;
    end else begin
      // Take a new record
      if (rec_push_i) begin
        rec_valid_q[rec_tail_q] <= 1'b1;
        rec_alloc_done_q[rec_tail_q] <= 1'b0;
        rec_tail_q <= rec_tail_q + 1'b1;
        if (!alloc_active && (rec_alloc_q == rec_tail_q)) begin
          alloc_rblk_q <= rec_i.first_rblk;
        end
      end

      // Allocate one slot per cycle
      if (alloc_stop || (alloc_fire && alloc_last)) begin
        rec_alloc_done_q[rec_alloc_q] <= 1'b1;
        rec_alloc_q <= rec_alloc_q + 1'b1;
        if (rec_valid_q[rec_alloc_q + 1'b1] || (rec_push_i && (rec_tail_q == rec_alloc_q + 1'b1)))
        begin
          alloc_rblk_q <= rec_valid_q[rec_alloc_q + 1'b1] ? rec_q[rec_alloc_q + 1'b1].first_rblk
                                                         : rec_i.first_rblk;
        end
      end else if (alloc_fire) begin
        alloc_rblk_q <= alloc_rblk_q + 1'b1;
      end
      if (slot_alloc) begin
        slot_valid_q[alloc_slot] <= 1'b1;
        slot_sent_q[alloc_slot] <= 1'b0;
        slot_back_q[alloc_slot] <= alloc_fire && arec.skip;
        slot_bad_q[alloc_slot] <= alloc_fire && arec.skip;
        slot_elem_q[alloc_slot] <= !alloc_fire;
        slot_tail_q <= slot_tail_q + 1'b1;
      end
      if (alloc_fire) begin
        if (alloc_count_q[arec.qidx] == '0) begin
          first_slot_q[arec.qidx] <= alloc_slot;
        end
        alloc_count_q[arec.qidx] <= alloc_count_q[arec.qidx] + 1'b1;
      end

      // Issue or drop the oldest unsent read
      if (send_fire) begin
        slot_sent_q[slot_send_q] <= 1'b1;
        slot_send_q <= slot_send_q + 1'b1;
      end else if (send_drop) begin
        slot_back_q[slot_send_q] <= 1'b1;
        slot_bad_q[slot_send_q] <= 1'b1;
        slot_send_q <= slot_send_q + 1'b1;
      end

      // Take read data
      if (r_valid_i) begin
        slot_back_q[r_slot] <= 1'b1;
        slot_bad_q[r_slot]  <= r_error;
      end

      // Release the oldest slot once no element group needs it
      if (free_fire) begin
        slot_valid_q[slot_head_q] <= 1'b0;
        slot_head_q <= slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_q + SlotCountW'(slot_alloc) - SlotCountW'(free_fire);
      unsent_count_q <= unsent_count_q + SlotCountW'(slot_alloc)
          - SlotCountW'(send_fire || send_drop);

      // Count reads each record still waits for
      for (int r = 0; r < LOAD_RECS; r++) begin
        logic add;
        logic sub_send;
        logic sub_back;
        add = alloc_fire && !arec.skip && (rec_alloc_q == rec_idx_t'(r));
        sub_send = send_drop && !slot_back_q[slot_send_q] && !slot_elem_q[slot_send_q]
            && (slot_rec_q[slot_send_q] == rec_idx_t'(r));
        sub_back = r_valid_i && !slot_elem_q[r_slot] && (slot_rec_q[r_slot] == rec_idx_t'(r));
        rec_pending_q[r] <= rec_pending_q[r] + SlotCountW'(add) - SlotCountW'(sub_send)
            - SlotCountW'(sub_back);
      end
      if (rec_retire) begin
        rec_valid_q[rec_head_q] <= 1'b0;
        rec_head_q <= rec_head_q + 1'b1;
      end

      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (alloc_i[q]) begin
          alloc_count_q[q] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_push_i) begin
      rec_q[rec_tail_q] <= rec_i;
    end
    if (slot_alloc) begin
      slot_qidx_q[alloc_slot] <= slot_alloc_qidx;
      slot_rblk_q[alloc_slot] <= alloc_rblk_q;
      slot_rec_q[alloc_slot] <= rec_alloc_q;
      slot_block_q[alloc_slot] <= alloc_fire ? {arec.ppn, alloc_pblk}
                                             : elem_q.paddr[PADDR_W-1:BLOCK_OFF_W];
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // Load buffer
  slot_t buf_read_idx;
  logic [1:0][EG_W-1:0] buf_read_data;

  spw_lsu_rdbuf #(
      .Depth(Slots)
  ) u_buffer (
      .clk_i(clk_i),
      .write_i(r_valid_i),
      .write_idx_i(r_slot),
      .write_data_i(r_i.data),
      .read_idx_i(buf_read_idx),
      .read_data_o(buf_read_data)
  );

  // Element assembly
  logic elem_cancel;
  qmask_t xlate_done;
  logic asm_count_valid;
  qidx_t asm_count_qidx;
  logic asm_head_valid;
  qidx_t asm_head_qidx;
  entry_idx_t asm_head_entry;
  logic asm_pop;
  entry_idx_t w1_entry_q;
  logic [EG_W-1:0] asm_read_data;
  eg_be_t asm_read_be;
  qmask_t asm_held;
  logic asm_idle;

  assign elem_cancel = send_drop && !slot_back_q[slot_send_q] && slot_elem_q[slot_send_q];

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      xlate_done[q] = xstate_i[q].done;
    end
  end

  spw_lsu_assembly #(
      .Depth(Entries),
      .Slots(Slots)
  ) u_assembly (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .done_i(xlate_done),
      .discarded_i(ent_discarded_i),
      .record_valid_i(elem_valid_q),
      .record_qidx_i(elem_q.qidx),
      .record_eg_i(elem_eg),
      .record_field_i(elem_q.field),
      .record_nf_i(elem_nf),
      .record_take_i(elem_take),
      .record_read_i(!elem_q.skip),
      .record_slot_i(alloc_slot),
      .record_eew_i(elem_eew),
      .record_pos_i(elem_pos),
      .record_rotate_i(elem_rotate),
      .record_room_o(elem_room),
      .beat_valid_i(r_valid_i),
      .beat_slot_i(r_slot),
      .beat_error_i(r_error),
      .beat_data_i(r_i.data),
      .cancel_i(elem_cancel),
      .cancel_slot_i(slot_send_q),
      .count_valid_o(asm_count_valid),
      .count_qidx_o(asm_count_qidx),
      .head_valid_o(asm_head_valid),
      .head_qidx_o(asm_head_qidx),
      .head_entry_o(asm_head_entry),
      .pop_i(asm_pop),
      .read_entry_i(w1_entry_q),
      .read_data_o(asm_read_data),
      .read_be_o(asm_read_be),
      .held_o(asm_held),
      .idle_o(asm_idle)
  );

  // Error events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      err_valid_o <= r_valid_i && r_error;
      if (r_valid_i && r_error) begin
        err_o <= '0;
        err_o.valid <= 1'b1;
        err_o.is_write <= 1'b0;
        err_o.resp <= r_i.resp;
        err_o.tag <= ent_i[slot_qidx_q[r_slot]].tag;
        err_o.addr <= {slot_block_q[r_slot], {BLOCK_OFF_W{1'b0}}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane writes
  // ---------------------------------------------------------------------------

  lsu_entry_t gent;
  xlate_state_t gxs;
  rel_byte_t grant_byte_end;
  rblk_t grant_rblk_end;
  logic [1:0] grant_need;
  logic [1:0] grant_ready;
  slot_t [1:0] grant_slot;
  logic grant_empty;
  logic credit_available;
  logic credit_idle;

  // Count the ready element groups of the loads being granted
  // The sequencer grants loads in program order, so only the two oldest loads with grants left
  // are evaluated. The second one covers the cycles in which the last grant of the first is
  // still on its way. An element group is ready when it has no active bytes or when every block
  // it reads is back and its mask is in. A beat that arrives in this cycle already counts,
  // because the count is registered and the buffer is read after the grant.
  localparam int unsigned Evaluators = 2;

  typedef struct packed {
    logic valid;
    logic elem;
    qidx_t qidx;
    iid_t iid;
    eg_idx_t eg_lo;
    rel_byte_t byte_lo;
    rel_byte_t byte_end;
    rblk_t rblk_lo;
    rblk_t block_end;
    logic unaligned;
    slot_t first_slot;
    logic [RBLK_W-1:0] alloc_count;
    logic mask_missing;
  } eval_t;

  logic [QUEUE_DEPTH-1:0][EG_IDX_W:0] ready_count_q;
  logic [QUEUE_DEPTH-1:0][EG_IDX_W:0] ready_count_d;
  qmask_t closed_q;
  qmask_t candidate;
  eval_t [Evaluators-1:0] eval_d;
  eval_t [Evaluators-1:0] eval_q;
  logic [Evaluators-1:0] eval_valid;
  logic [Evaluators-1:0] eval_advance;
  logic [Evaluators-1:0][EG_IDX_W:0] eval_count;

  // Pick the two oldest loads with grants left, then register what their check needs
  // The pick is two cycles old and the fields one cycle old when they are used. A pick that is
  // no longer a candidate is ignored. Every field only moves towards readiness, except the end
  // of the access after a fault, which merely delays a group past the fault by one cycle.
  logic [Evaluators-1:0] picked;
  qidx_t [Evaluators-1:0] pick;
  logic [Evaluators-1:0] picked_q;
  qidx_t [Evaluators-1:0] pick_q;

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      candidate[q] = ent_valid_i[q] && !ent_i[q].is_store && !ent_discarded_i[q] && !done_o[q]
          && !ent_i[q].empty && !closed_q[q] && (ent_i[q].elem || (eg_next_q[q] < ent_i[q].eg_end));
    end
    picked = '0;
    pick   = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      qidx_t q;
      q = head_i + qidx_t'(k);
      if (candidate[q] && !picked[0]) begin
        picked[0] = 1'b1;
        pick[0]   = q;
      end else if (candidate[q] && !picked[1]) begin
        picked[1] = 1'b1;
        pick[1]   = q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= '0;
      pick_q   <= '0;
    end else begin
      picked_q <= picked;
      pick_q   <= pick;
    end
  end

  always_comb begin
    for (int e = 0; e < Evaluators; e++) begin
      lsu_entry_t ent;
      ent = ent_i[pick_q[e]];
      eval_d[e].valid = picked_q[e];
      eval_d[e].elem = ent.elem;
      eval_d[e].qidx = pick_q[e];
      eval_d[e].iid = ent.iid;
      eval_d[e].eg_lo = ent.eg_lo;
      eval_d[e].byte_lo = ent.byte_lo;
      eval_d[e].byte_end = end_byte(ent, xstate_i[pick_q[e]]);
      eval_d[e].rblk_lo = ent.rblk_lo;
      eval_d[e].block_end = end_rblk(ent, xstate_i[pick_q[e]]);
      eval_d[e].unaligned = (ent.base[BLOCK_OFF_W-1:0] != '0);
      eval_d[e].first_slot = first_slot_q[pick_q[e]];
      eval_d[e].alloc_count = alloc_count_q[pick_q[e]];
      eval_d[e].mask_missing = ent.masked && !mask_ready_i[pick_q[e]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q <= '0;
    end else begin
      eval_q <= eval_d;
    end
  end

  // Check the next element group of each
  for (genvar e = 0; e < Evaluators; e++) begin : g_eval
    // verilator lint_off UNUSEDSIGNAL
    // The iid is published by the caller
    eval_t ev;
    // verilator lint_on UNUSEDSIGNAL
    rblk_t eg;
    logic [1:0] back;
    logic empty;

    assign ev = eval_q[e];
    assign eval_valid[e] = ev.valid && candidate[ev.qidx];
    assign eg = rblk_t'(ev.eg_lo) + rblk_t'(ready_count_q[ev.qidx]);
    assign empty = (rel_byte_t'({eg, {BLOCK_OFF_W{1'b0}}}) + rel_byte_t'(EG_BYTES) <= ev.byte_lo)
        || (rel_byte_t'({eg, {BLOCK_OFF_W{1'b0}}}) >= ev.byte_end);

    always_comb begin
      for (int b = 0; b < 2; b++) begin
        rblk_t block;
        rblk_t index;
        slot_t slot;
        logic  need;
        block = eg + rblk_t'(b);
        index = block - ev.rblk_lo;
        slot = ev.first_slot + slot_t'(index);
        need = (block >= ev.rblk_lo) && (block < ev.block_end) && ((b == 0) || ev.unaligned);
        back[b] = !need || ((index < ev.alloc_count)
            && (slot_back_q[slot] || (r_valid_i && (r_slot == slot))));
      end
    end

    // Element-wise loads are counted by the assembly buffer instead
    assign eval_advance[e] = eval_valid[e] && !ev.elem && (32'(ready_count_q[ev.qidx]) < MAX_EGS)
        && (empty || (&back && !ev.mask_missing));
    assign eval_count[e] = ready_count_q[ev.qidx] + (EG_IDX_W + 1)'(eval_advance[e]);
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      ready_count_d[q] = ready_count_q[q];
      for (int e = 0; e < Evaluators; e++) begin
        if (eval_advance[e] && (eval_q[e].qidx == qidx_t'(q))) begin
          ready_count_d[q] = ready_count_q[q] + 1'b1;
        end
      end
      if (asm_count_valid && (asm_count_qidx == qidx_t'(q))) begin
        ready_count_d[q] = ready_count_d[q] + 1'b1;
      end
      if (alloc_i[q]) begin
        ready_count_d[q] = '0;
      end
    end
  end

  // Close every older load once a younger one takes a grant, whatever its own count says
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_count_q <= '0;
      closed_q <= '0;
    end else begin
      ready_count_q <= ready_count_d;
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (alloc_i[q]) begin
          closed_q[q] <= 1'b0;
        end else if (grant_fire && grant_hit && older(qidx_t'(q), grant_qidx, head_i)) begin
          closed_q[q] <= 1'b1;
        end
      end
    end
  end

  // Publish the counts by iid from registers
  // A load with grants left shows its count, or zero until it is evaluated. Every other iid
  // shows the all-ones value, and any grant for it writes nothing.
  ldw_count_t [WINDOW_DEPTH-1:0] ldw_count_d;
  iid_mask_t waiting;

  always_comb begin
    waiting = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (candidate[q]) begin
        waiting[ent_i[q].iid] = 1'b1;
      end
    end
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      ldw_count_d[i] = waiting[i] ? '0 : LDW_COUNT_ALL;
      for (int e = Evaluators - 1; e >= 0; e--) begin
        if (eval_valid[e] && (eval_q[e].iid == iid_t'(i))) begin
          ldw_count_d[i] = ldw_count_t'(eval_count[e]);
        end
      end
    end
    if (new_load_i) begin
      ldw_count_d[new_iid_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldw_count_o <= '{default: '0};
    end else begin
      ldw_count_o <= ldw_count_d;
    end
  end

  // Find the live load of the granted iid
  always_comb begin
    grant_hit  = 1'b0;
    grant_qidx = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (ent_valid_i[q] && !ent_discarded_i[q] && !done_o[q] && !ent_i[q].is_store
          && (ent_i[q].iid == ldw_i.iid)) begin
        grant_hit  = 1'b1;
        grant_qidx = qidx_t'(q);
      end
    end
  end

  assign gent = ent_i[grant_qidx];
  assign gxs = xstate_i[grant_qidx];
  assign grant_byte_end = end_byte(gent, gxs);
  assign grant_rblk_end = end_rblk(gent, gxs);
  assign grant_empty = !grant_hit
      || (rel_byte_t'({ldw_i.eg, {BLOCK_OFF_W{1'b0}}}) + rel_byte_t'(EG_BYTES) <= gent.byte_lo)
      || (rel_byte_t'({ldw_i.eg, {BLOCK_OFF_W{1'b0}}}) >= grant_byte_end);

  // Locate the one or two blocks of the granted element group
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rblk_t block;
      rblk_t index;
      block = rblk_t'(ldw_i.eg) + rblk_t'(b);
      index = block - gent.rblk_lo;
      grant_need[b] = (block >= gent.rblk_lo) && (block < grant_rblk_end)
          && ((b == 0) || (gent.base[BLOCK_OFF_W-1:0] != '0));
      grant_slot[b] = first_slot_q[grant_qidx] + slot_t'(index);
      grant_ready[b] = !grant_need[b] || ((index < alloc_count_q[grant_qidx])
          && (slot_back_q[grant_slot[b]] || (r_valid_i && (r_slot == grant_slot[b]))));
    end
  end

  // Take the oldest complete assembly entry for a grant of an element-wise load
  // Grants of such a load arrive in the order its entries were opened, so the entry at the head
  // is the granted one. Grants past its last entry find none and are written with no bytes.
  // The head is matched on its load's iid rather than on the queue search, which keeps the
  // translation state off the pop. The load of a counted entry is never done, and only one live
  // entry has a given iid, so both give the same answer (elem_grant_matches_search).
  logic grant_elem;
  logic grant_match;
  assign grant_elem = grant_hit && gent.elem;
  assign grant_match = asm_head_valid && (ent_i[asm_head_qidx].iid == ldw_i.iid);
  assign asm_pop = grant_fire && grant_match;

  // Accept any grant while a lane write credit is free
  assign ldw_ready_o = credit_available;
  assign grant_fire = ldw_valid_i && ldw_ready_o;

  spw_lsu_credit #(
      .Credits(RAW_CREDITS)
  ) u_credit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .spend_i(grant_fire),
      .done_i(write_done_i),
      .available_o(credit_available),
      .idle_o(credit_idle)
  );

  // Write stage one: read the buffer
  logic w1_valid_q;
  logic w1_empty_q;
  logic w1_elem_q;
  lsu_entry_t w1_ent;
  qidx_t w1_qidx_q;
  ldw_grant_t w1_grant_q;
  logic [1:0] w1_need_q;
  slot_t [1:0] w1_slot_q;
  rel_byte_t w1_byte_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
      eg_next_q  <= '0;
    end else begin
      w1_valid_q <= grant_fire;
      if (grant_fire && grant_hit) begin
        eg_next_q[grant_qidx] <= (EG_IDX_W + 1)'(ldw_i.eg) + 1'b1;
      end
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (alloc_i[q]) begin
          eg_next_q[q] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_fire) begin
      w1_empty_q <= grant_elem ? !grant_match : grant_empty;
      w1_elem_q <= grant_elem;
      w1_entry_q <= asm_head_entry;
      w1_qidx_q <= grant_qidx;
      w1_grant_q <= ldw_i;
      w1_need_q <= grant_need;
      w1_slot_q <= grant_slot;
      w1_byte_end_q <= grant_byte_end;
      w1_ent <= gent;
    end
  end

  assign buf_read_idx = w1_slot_q[0];

  // Shift the two blocks into register byte order, largest step first to keep the stages narrow
  logic [BLOCK_OFF_W-1:0] w1_off;
  logic [2*EG_W-1:0] w1_pair;
  logic [EG_W-1:0] w1_data;

  assign w1_off = w1_ent.base[BLOCK_OFF_W-1:0];

  always_comb begin
    w1_pair = {buf_read_data[1], buf_read_data[0]};
    for (int k = BLOCK_OFF_W - 1; k >= 0; k--) begin
      if (w1_off[k]) begin
        w1_pair = w1_pair >> (8 << k);
      end
    end
  end

  assign w1_data = w1_elem_q ? asm_read_data : w1_pair[EG_W-1:0];

  // Pick the v0 bits of the group, one bit per element
  vmask_t w1_mask;
  eg_be_t w1_active;

  always_comb begin
    eg_idx_t eg;
    logic [EG_BYTES-1:0] bits8;
    logic [EG_BYTES/2-1:0] bits16;
    logic [EG_BYTES/4-1:0] bits32;
    logic [EG_BYTES/8-1:0] bits64;
    eg = w1_grant_q.eg;
    w1_mask = mask_i[w1_ent.mask_slot];
    bits8 = w1_mask[eg*EG_BYTES+:EG_BYTES];
    bits16 = w1_mask[eg*(EG_BYTES/2)+:EG_BYTES/2];
    bits32 = w1_mask[eg*(EG_BYTES/4)+:EG_BYTES/4];
    bits64 = w1_mask[eg*(EG_BYTES/8)+:EG_BYTES/8];
    for (int b = 0; b < EG_BYTES; b++) begin
      unique case (w1_ent.eew)
        EW8: w1_active[b] = bits8[b];
        EW16: w1_active[b] = bits16[b/2];
        EW32: w1_active[b] = bits32[b/4];
        default: w1_active[b] = bits64[b/8];
      endcase
    end
  end

  // Form the byte enables
  // Bytes at or past 32 - w1_off come from the upper block.
  eg_be_t w1_be;
  eg_be_t w1_upper;
  logic [1:0] w1_block_ok;
  logic [EG_W-1:0] w1_be_bits;
  logic [EG_W-1:0] w1_fill;

  assign w1_upper = ~(eg_be_t'('1) >> w1_off);

  always_comb begin
    lsu_entry_t body;
    body = w1_ent;
    body.masked = 1'b0;
    for (int k = 0; k < 2; k++) begin
      w1_block_ok[k] = w1_need_q[k] && !slot_bad_q[w1_slot_q[k]];
    end
    w1_be = eg_enables(body, w1_byte_end_q, rblk_t'(w1_grant_q.eg), '0);
    for (int b = 0; b < EG_BYTES; b++) begin
      if (w1_empty_q || !w1_block_ok[w1_upper[b]] || (w1_ent.masked && !w1_active[b])) begin
        w1_be[b] = 1'b0;
      end
    end
    if (w1_elem_q) begin
      w1_be = w1_empty_q ? '0 : asm_read_be;
    end
    for (int b = 0; b < EG_BYTES; b++) begin
      w1_be_bits[b*8+:8] = {8{w1_be[b]}};
    end
    // Disabled bits inside a written mask-layout lane byte are tail bits, so they are set
    w1_fill = w1_data | ~w1_be_bits;
  end

  lane_word_t [NUM_LANES-1:0] w1_lane_data;
  lane_be_t   [NUM_LANES-1:0] w1_lane_be;

  spw_unstripe u_unstripe_data (
      .layout_i(w1_ent.data_layout),
      .eg_i(w1_ent.data_layout == LAYOUT_MASK ? w1_fill : w1_data),
      .lanes_o(w1_lane_data)
  );

  // Place the byte enables by lane, with the byte mapping of spw_unstripe
  // In the mask layout, lane byte k of every lane holds bits of register bytes 4k to 4k+3.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int b = 0; b < LANE_WORD_BYTES; b++) begin
        unique case (w1_ent.data_layout)
          LAYOUT_E8: w1_lane_be[lane][b] = w1_be[b*NUM_LANES+lane];
          LAYOUT_E16: w1_lane_be[lane][b] = w1_be[((b/2)*NUM_LANES+lane)*2+b%2];
          LAYOUT_E32: w1_lane_be[lane][b] = w1_be[((b/4)*NUM_LANES+lane)*4+b%4];
          LAYOUT_E64: w1_lane_be[lane][b] = w1_be[lane*8+b];
          default: w1_lane_be[lane][b] = |w1_be[b*4+:4];
        endcase
      end
    end
  end

  // Write stage two: drive the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wr_valid_o <= 1'b0;
    end else begin
      lane_wr_valid_o <= w1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w1_valid_q) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_wr_o[lane].iid  <= w1_grant_q.iid;
        lane_wr_o[lane].word <= w1_grant_q.word;
        lane_wr_o[lane].data <= w1_lane_data[lane];
        lane_wr_o[lane].be   <= w1_lane_be[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry status
  // ---------------------------------------------------------------------------

  // Count the read slots of each entry instead of searching the ring for it
  logic [QUEUE_DEPTH-1:0][SlotCountW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        held_q[q] <= held_q[q] + SlotCountW'(slot_alloc && (slot_alloc_qidx == qidx_t'(q)))
            - SlotCountW'(free_fire && (free_qidx == qidx_t'(q)));
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      logic elem_held;
      logic fault_end;
      // Stop at the fault block, which is also the element group past the last one written
      fault_end = xstate_i[q].fault && ((xstate_i[q].fault_rblk <= ent_i[q].rblk_lo)
          || (rblk_t'(eg_next_q[q]) >= xstate_i[q].fault_rblk));
      elem_held = elem_valid_q && (elem_q.qidx == qidx_t'(q));
      if (ent_i[q].elem) begin
        done_o[q] = ent_valid_i[q] && !ent_i[q].is_store && xstate_i[q].done && !elem_held
            && !asm_held[q];
      end else begin
        done_o[q] = ent_valid_i[q] && !ent_i[q].is_store && xstate_i[q].done
            && (ent_i[q].empty || (eg_next_q[q] >= ent_i[q].eg_end) || fault_end);
      end
      busy_o[q] = (w1_valid_q && (w1_qidx_q == qidx_t'(q))) || (held_q[q] != '0) || elem_held
          || asm_held[q];
      for (int r = 0; r < LOAD_RECS; r++) begin
        if (rec_valid_q[r] && (rec_q[r].qidx == qidx_t'(q))) begin
          busy_o[q] = 1'b1;
        end
      end
    end
  end

  // Outstanding reads
  logic ar_fire;
  assign ar_fire = ar_valid_o && ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + SlotCountW'(ar_fire) - SlotCountW'(r_valid_i);
    end
  end

  assign idle_o = (slot_count_q == '0) && (rec_valid_q == '0) && !ar_valid_o
      && (outstanding_q == '0) && !w1_valid_q && !lane_wr_valid_o && credit_idle && !elem_valid_q
      && asm_idle;

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  reads_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= Slots);
  read_data_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> slot_valid_q[r_slot] && slot_sent_q[r_slot] && !slot_back_q[r_slot]);
  send_behind_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unsent_count_q <= slot_count_q);
  single_beat_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_i.last);
  no_slot_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_alloc |-> !slot_valid_q[alloc_slot]);
  elem_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_i && !elem_ready_o |=> elem_valid_i && $stable(
      elem_i
  ));
  elem_grant_finds_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_fire && grant_elem |-> grant_match);
  elem_grant_matches_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_fire && grant_match |-> grant_elem && (grant_qidx == asm_head_qidx));
  ordered_single_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_fire && slot_elem_q[slot_send_q] && ent_i[send_qidx].ordered |-> outstanding_q == '0);
  records_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_push_i |-> rec_i.first_rblk < rec_i.end_rblk);
  grant_waits_for_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_fire && !grant_empty && !grant_elem
        |-> &grant_ready && (!gent.masked || mask_ready_i[grant_qidx]));

  // Check that bytes of a slot whose read was never sent are already disabled before the bad
  // mark applies. Skip slots hold only inactive elements and discarded loads get no grants.
  logic [EG_BYTES-1:0] w1_unread_enabled;

  always_comb begin
    eg_be_t body;
    logic   upper;
    body = eg_enables(w1_ent, w1_byte_end_q, rblk_t'(w1_grant_q.eg), mask_i[w1_ent.mask_slot]);
    for (int b = 0; b < EG_BYTES; b++) begin
      upper = ({1'b0, 5'(b)} + {1'b0, w1_off}) >= 6'(EG_BYTES);
      w1_unread_enabled[b] = body[b] && !w1_empty_q && w1_need_q[upper]
          && !slot_sent_q[w1_slot_q[upper]];
    end
  end

  neighbour_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w1_valid_q |-> w1_slot_q[1] == w1_slot_q[0] + 1'b1);

  qmask_t held_mismatch;
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      logic found;
      found = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid_q[s] && (slot_qidx_q[s] == qidx_t'(q))) begin
          found = 1'b1;
        end
      end
      held_mismatch[q] = found != (held_q[q] != '0);
    end
  end
  held_counts_match_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_mismatch == '0);

  unsent_slots_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w1_valid_q && !w1_elem_q |-> w1_unread_enabled == '0);

  // Check both halves of the slot release argument for every block a page-wise grant reads
  for (genvar b = 0; b < 2; b++) begin : g_reuse_check
    rblk_t grant_block;
    rblk_t w1_block;
    slot_t w1_slot;
    logic  w1_reads;
    assign grant_block = rblk_t'(ldw_i.eg) + rblk_t'(b);
    assign w1_block = rblk_t'(w1_grant_q.eg) + rblk_t'(b);
    assign w1_slot = w1_slot_q[b];
    assign w1_reads = w1_valid_q && !w1_elem_q && !w1_empty_q && w1_need_q[b];

    grant_slot_holds_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire && !grant_empty && !grant_elem && grant_need[b]
          |-> slot_valid_q[grant_slot[b]] && (slot_qidx_q[grant_slot[b]] == grant_qidx)
              && (slot_rblk_q[grant_slot[b]] == grant_block));

    // A slot that is free at the buffer read was freed by the grant itself, so nothing new of it
    // can be on AR yet
    buffer_read_before_reuse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      w1_reads |-> (!slot_valid_q[w1_slot]
                    || (slot_back_q[w1_slot] && (slot_qidx_q[w1_slot] == w1_qidx_q)
                        && (slot_rblk_q[w1_slot] == w1_block)))
                   && !(ar_valid_o && (slot_t'(ar_o.id) == w1_slot)));
  end
`endif

endmodule

// LSU store pipeline

module spw_lsu_store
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
    input iid_mask_t permit_i,
    output qmask_t done_o,
    output qmask_t busy_o,

    // Page records
    input logic rec_push_i,
    input logic elem_valid_i,
    input elem_rec_t elem_i,
    input qmask_t order_hold_i,
    output logic elem_ready_o,
    input page_rec_t rec_i,
    output logic rec_free_o,
    output logic [STORE_RECS-1:0] rec_valid_o,
    output page_rec_t [STORE_RECS-1:0] rec_o,
    input logic [LOAD_RECS-1:0] load_rec_valid_i,
    input page_rec_t [LOAD_RECS-1:0] load_rec_i,

    // Store data from the lanes, in memory order
    output logic seg_room_o,
    output seg_idx_t seg_tail_o,
    input logic seg_alloc_i,
    input qidx_t seg_alloc_qidx_i,
    input eg_idx_t seg_alloc_eg_i,
    input logic seg_fill_i,
    input seg_idx_t seg_fill_idx_i,
    input logic [EG_W-1:0] seg_fill_data_i,

    // AXI write channels
    output logic aw_valid_o,
    output axi_ax_t aw_o,
    input logic aw_ready_i,
    output logic w_valid_o,
    output axi_w_t w_o,
    input logic w_ready_i,
    input logic b_valid_i,
    input axi_b_t b_i,

    // Completion, errors and status
    output logic store_done_valid_o,
    output iid_t store_done_iid_o,
    output logic err_valid_o,
    output err_record_t err_o,
    output logic idle_o
);

  localparam int unsigned WriteSlots = Cfg.write_slots;
  localparam int unsigned WSlotW = $clog2(WriteSlots);
  localparam int unsigned WCountW = $clog2(WriteSlots + 1);
  localparam int unsigned MaxBeats = Cfg.max_burst_beats;
  localparam int unsigned BeatIdxW = $clog2(MaxBeats);
  localparam int unsigned BurstFifoDepth = 4;
  localparam logic [2:0] BeatSize = 3'($clog2(EG_BYTES));
  // Overlap checks compare the low page number bits only. Two pages that match there make a
  // request wait longer than needed, never less.
  localparam int unsigned CheckPpnW = 8;

  typedef logic [WSlotW-1:0] wslot_t;

  // Element writes are one-beat bursts that carry their buffer entry and byte lane
  typedef struct packed {
    qidx_t qidx;
    rblk_t rblk;
    logic [BeatIdxW:0] beats;
    logic elem;
    seg_idx_t seg;
    logic [BLOCK_OFF_W-1:0] rotate;
    logic [BLOCK_OFF_W-1:0] lo;
    logic [BLOCK_OFF_W:0] hi;
    seg_idx_t eg_base;
  } burst_t;

  function automatic logic older(input qidx_t a, input qidx_t b, input qidx_t head);
    return (a - head) < (b - head);
  endfunction

  // ---------------------------------------------------------------------------
  // Store data buffer, a ring of element groups in arrival order
  // ---------------------------------------------------------------------------

  logic [STORE_EGS-1:0] seg_valid_q;
  logic [STORE_EGS-1:0] seg_filled_q;
  qidx_t [STORE_EGS-1:0] seg_qidx_q;
  eg_idx_t [STORE_EGS-1:0] seg_eg_q;
  seg_idx_t seg_head_q;
  seg_idx_t seg_tail_q;
  logic [SEG_IDX_W:0] seg_count_q;

  // Per-entry progress
  seg_idx_t [QUEUE_DEPTH-1:0] first_seg_q;
  eg_idx_t [QUEUE_DEPTH-1:0] first_eg_q;
  qmask_t seg_started_q;
  logic [QUEUE_DEPTH-1:0][SEG_IDX_W+1:0] seg_fill_q;
  logic [QUEUE_DEPTH-1:0][RBLK_W-1:0] beats_done_q;
  logic [QUEUE_DEPTH-1:0][WCountW-1:0] bursts_q;
  seg_idx_t [QUEUE_DEPTH-1:0] elem_used_q;
  qmask_t done_q;

  assign seg_room_o = (32'(seg_count_q) < STORE_EGS);
  assign seg_tail_o = seg_tail_q;

  // ---------------------------------------------------------------------------
  // Page records
  // ---------------------------------------------------------------------------

  page_rec_t [STORE_RECS-1:0] rec_q;
  logic [STORE_RECS-1:0] rec_valid_q;
  logic [STORE_RECS-1:0] rec_sent_q;
  logic [STORE_RECS-1:0][WCountW-1:0] rec_bursts_q;
  rec_idx_t rec_tail_q;
  rec_idx_t rec_send_q;
  rec_idx_t rec_head_q;
  rblk_t send_rblk_q;

  // ---------------------------------------------------------------------------
  // Burst formation
  // ---------------------------------------------------------------------------

  page_rec_t srec;
  lsu_entry_t sent;
  qidx_t sq;
  logic send_active;
  logic send_skip;
  pblk_t send_pblk;
  logic [BeatIdxW:0] send_beats;
  rblk_t send_end;
  logic send_last;
  logic send_data_ready;
  logic send_load_wait;
  logic send_write_wait;
  logic send_ready;
  logic send_fire;
  logic elem_want;
  logic elem_fire;
  logic any_fire;
  qidx_t fire_qidx;
  logic aw_free;
  logic burst_full;
  logic burst_empty;
  burst_t burst_in;
  burst_t burst_queued;
  burst_t burst_direct;
  burst_t burst_head;
  logic burst_pop;
  logic w_free;
  logic elem_direct;
  logic free_valid;
  logic [AXI_ID_W-1:0] free_id;
  logic [WriteSlots-1:0] wslot_busy;
  logic [WCountW-1:0] wslot_count;
  logic tracker_error;

  // Write slot table
  logic [WriteSlots-1:0][PPN_W-1:0] wslot_ppn_q;
  pblk_t [WriteSlots-1:0] wslot_pblk_q;
  logic [WriteSlots-1:0][BeatIdxW:0] wslot_beats_q;
  qidx_t [WriteSlots-1:0] wslot_qidx_q;
  rec_idx_t [WriteSlots-1:0] wslot_rec_q;
  logic [WriteSlots-1:0] wslot_elem_q;
  logic [WriteSlots-1:0][BLOCK_OFF_W-1:0] wslot_lo_q;
  logic [WriteSlots-1:0][BLOCK_OFF_W:0] wslot_hi_q;

  assign srec = rec_q[rec_send_q];
  assign sq = srec.qidx;
  assign sent = ent_i[sq];
  assign send_active = rec_valid_q[rec_send_q] && !rec_sent_q[rec_send_q];

  // A skipped page counts its blocks as written, which frees store data groups, so it waits
  // until the bursts its access sent before it have completed
  assign send_skip = send_active && (ent_discarded_i[sq] || (srec.skip && (bursts_q[sq] == '0)));
  assign send_pblk = srec.first_pblk + PBLK_W'(send_rblk_q - srec.first_rblk);

  // Bursts stop at every eighth block, so they never cross a 4 KiB page
  always_comb begin
    rblk_t left;
    left = srec.end_rblk - send_rblk_q;
    send_beats = (BeatIdxW + 1)'(MaxBeats) - (BeatIdxW + 1)'(send_pblk[BeatIdxW-1:0]);
    if (left < rblk_t'(send_beats)) begin
      send_beats = (BeatIdxW + 1)'(left);
    end
    send_end  = send_rblk_q + rblk_t'(send_beats);
    send_last = (send_end >= srec.end_rblk);
  end

  // Every element group the burst touches must be in the buffer
  // The groups are clipped at the end of the whole access, not at a fault, which keeps the
  // translation state off the send path. A page record never reaches past the fault block, so the
  // fault never clips a burst (send_clip_ignores_fault).
  always_comb begin
    rblk_t need_lo;
    rblk_t need_hi;
    rblk_t eg_end;
    rblk_t have_lo;
    rblk_t have_hi;
    eg_end  = rblk_t'(sent.eg_end);
    need_lo = send_rblk_q;
    if ((sent.base[BLOCK_OFF_W-1:0] != '0) && (need_lo != '0)) begin
      need_lo = need_lo - 1'b1;
    end
    if (need_lo < rblk_t'(sent.eg_lo)) begin
      need_lo = rblk_t'(sent.eg_lo);
    end
    need_hi = send_end;
    if (need_hi > eg_end) begin
      need_hi = eg_end;
    end
    have_lo = rblk_t'(first_eg_q[sq]);
    have_hi = have_lo + rblk_t'(seg_fill_q[sq]);
    send_data_ready = (need_lo >= need_hi)
        || ((seg_fill_q[sq] != '0) && (need_lo >= have_lo) && (need_hi <= have_hi));
    if (sent.masked && !mask_ready_i[sq]) begin
      send_data_ready = 1'b0;
    end
  end

  // Wait for older overlapping loads until their read data is in
  always_comb begin
    send_load_wait = 1'b0;
    for (int r = 0; r < LOAD_RECS; r++) begin
      logic [PBLK_W:0] first;
      logic [PBLK_W:0] last;
      first = {1'b0, load_rec_i[r].first_pblk};
      last  = first + (PBLK_W + 1)'(load_rec_i[r].end_rblk - load_rec_i[r].first_rblk);
      if (load_rec_valid_i[r] && !load_rec_i[r].skip && older(
              load_rec_i[r].qidx, sq, head_i
          ) && (load_rec_i[r].ppn[CheckPpnW-1:0] == srec.ppn[CheckPpnW-1:0]) &&
              ({1'b0, send_pblk} < last) &&
              (first < {1'b0, send_pblk} + (PBLK_W + 1)'(send_beats))) begin
        send_load_wait = 1'b1;
      end
    end
  end

  // Never have two overlapping writes outstanding
  always_comb begin
    send_write_wait = 1'b0;
    for (int s = 0; s < WriteSlots; s++) begin
      logic [PBLK_W:0] first;
      logic [PBLK_W:0] last;
      first = {1'b0, wslot_pblk_q[s]};
      last  = first + (PBLK_W + 1)'(wslot_beats_q[s]);
      if (wslot_busy[s] && (wslot_ppn_q[s][CheckPpnW-1:0] == srec.ppn[CheckPpnW-1:0])
          && ({1'b0, send_pblk} < last) && (first < {1'b0, send_pblk} + (PBLK_W + 1)'(send_beats)))
      begin
        send_write_wait = 1'b1;
      end
    end
  end

  assign aw_free = !aw_valid_o || aw_ready_i;
  assign send_ready = send_active && !srec.skip && !ent_discarded_i[sq] && permit_i[sent.iid]
      && !order_hold_i[sq] && send_data_ready && !send_load_wait && !send_write_wait
      && free_valid && aw_free && !burst_full;
  assign send_fire = send_ready && !elem_want;

  // ---------------------------------------------------------------------------
  // Element writes
  // ---------------------------------------------------------------------------

  qidx_t elem_qidx;
  pblock_t elem_block;
  logic [BLOCK_OFF_W-1:0] elem_lo;
  logic [BLOCK_OFF_W:0] elem_hi;
  logic [BLOCK_OFF_W-1:0] elem_rotate;
  seg_idx_t elem_seg;
  seg_idx_t elem_eg_base;
  qmask_t elem_open;
  qmask_t writes_idle;
  logic elem_idle;
  logic elem_beat;
  qidx_t bq;

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      writes_idle[q] = (bursts_q[q] == '0);
    end
  end

  spw_lsu_store_elem #(
      .Cfg(Cfg)
  ) u_elem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_i(ent_i),
      .ent_discarded_i(ent_discarded_i),
      .alloc_i(alloc_i),
      .permit_i(permit_i),
      .order_hold_i(order_hold_i),
      .open_o(elem_open),
      .elem_valid_i(elem_valid_i),
      .elem_ready_o(elem_ready_o),
      .elem_i(elem_i),
      .first_seg_i(first_seg_q),
      .seg_fill_i(seg_fill_q),
      .writes_idle_i(writes_idle),
      .slot_busy_i(wslot_busy),
      .slot_ppn_i(wslot_ppn_q),
      .slot_pblk_i(wslot_pblk_q),
      .slot_beats_i(wslot_beats_q),
      .slot_lo_i(wslot_lo_q),
      .slot_hi_i(wslot_hi_q),
      .want_o(elem_want),
      .job_qidx_o(elem_qidx),
      .job_block_o(elem_block),
      .job_lo_o(elem_lo),
      .job_hi_o(elem_hi),
      .job_rotate_o(elem_rotate),
      .job_seg_o(elem_seg),
      .job_eg_base_o(elem_eg_base),
      .fire_i(elem_fire),
      .beat_i(elem_beat),
      .beat_qidx_i(bq),
      .idle_o(elem_idle)
  );

  // Let element writes go first, so the deep burst checks stay off the element path. The order
  // holds never let a burst and an element write compete (writes_never_compete).
  assign elem_fire = elem_want && free_valid && aw_free && !burst_full;
  assign any_fire  = send_fire || elem_fire;
  assign fire_qidx = elem_fire ? elem_qidx : sq;

  always_comb begin
    burst_in.qidx = fire_qidx;
    burst_in.rblk = send_rblk_q;
    burst_in.beats = elem_fire ? (BeatIdxW + 1)'(1) : send_beats;
    burst_in.elem = elem_fire;
    burst_in.seg = elem_seg;
    burst_in.rotate = elem_rotate;
    burst_in.lo = elem_lo;
    burst_in.hi = elem_hi;
    burst_in.eg_base = elem_eg_base;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      aw_o <= '0;
    end else begin
      if (aw_ready_i) begin
        aw_valid_o <= 1'b0;
      end
      if (any_fire) begin
        aw_valid_o <= 1'b1;
        aw_o <= '0;
        aw_o.id <= free_id;
        aw_o.addr <= elem_fire ? {elem_block, {BLOCK_OFF_W{1'b0}}}
                               : {srec.ppn, send_pblk, {BLOCK_OFF_W{1'b0}}};
        aw_o.len <= elem_fire ? 8'd0 : 8'(send_beats - 1'b1);
        aw_o.size <= BeatSize;
        aw_o.burst <= AXI_BURST_INCR;
        aw_o.cache <= 4'b0011;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_fire) begin
      wslot_ppn_q[wslot_t'(free_id)] <= elem_fire ? elem_block[PBLOCK_W-1:PBLK_W] : srec.ppn;
      wslot_pblk_q[wslot_t'(free_id)] <= elem_fire ? elem_block[PBLK_W-1:0] : send_pblk;
      wslot_beats_q[wslot_t'(free_id)] <= burst_in.beats;
      wslot_qidx_q[wslot_t'(free_id)] <= fire_qidx;
      wslot_rec_q[wslot_t'(free_id)] <= rec_send_q;
      wslot_elem_q[wslot_t'(free_id)] <= elem_fire;
      wslot_lo_q[wslot_t'(free_id)] <= elem_fire ? elem_lo : '0;
      wslot_hi_q[wslot_t'(free_id)] <= elem_fire ? elem_hi : (BLOCK_OFF_W + 1)'(EG_BYTES);
    end
  end

  spw_fifo #(
      .data_t(burst_t),
      .Depth (BurstFifoDepth)
  ) u_bursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (any_fire && !elem_direct),
      .data_i (burst_in),
      .full_o (burst_full),
      .pop_i  (burst_pop),
      .data_o (burst_queued),
      .empty_o(burst_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  logic [BeatIdxW:0] beat_q;
  rblk_t beat_rblk;
  qidx_t page_qidx;
  lsu_entry_t bent;
  logic beat_fire;
  logic beat_last;
  seg_idx_t ring_read_idx;
  logic [1:0][EG_W-1:0] ring_read_data;
  logic [4:0] boff;
  logic [2*EG_W-1:0] beat_pair;
  logic [2*EG_BYTES-1:0] be_pair;
  eg_be_t be_low;
  eg_be_t be_high;
  rel_byte_t bbyte_end;

  // Send an element's beat together with its AW when nothing waits for W, which shortens the
  // write slot's round trip by a cycle
  always_comb begin
    burst_direct = '0;
    burst_direct.qidx = elem_qidx;
    burst_direct.beats = (BeatIdxW + 1)'(1);
    burst_direct.elem = 1'b1;
    burst_direct.seg = elem_seg;
    burst_direct.rotate = elem_rotate;
    burst_direct.lo = elem_lo;
    burst_direct.hi = elem_hi;
    burst_direct.eg_base = elem_eg_base;
  end

  assign w_free = !w_valid_o || w_ready_i;
  assign elem_direct = elem_fire && burst_empty && w_free;
  assign burst_head = burst_empty ? burst_direct : burst_queued;
  assign bq = burst_head.qidx;
  assign beat_fire = w_free && (!burst_empty || elem_direct);
  assign beat_last = (beat_q + 1'b1) == burst_head.beats;
  assign burst_pop = beat_fire && !burst_empty && beat_last;
  assign elem_beat = beat_fire && burst_head.elem;

  // Look up page beats through the burst queue alone
  // Only element beats bypass the queue, so the element queue's outputs reach the buffer read
  // through the final multiplexer only.
  assign page_qidx = burst_queued.qidx;
  assign bent = ent_i[page_qidx];
  assign boff = burst_head.elem ? burst_head.rotate : bent.base[BLOCK_OFF_W-1:0];
  assign beat_rblk = burst_head.rblk + rblk_t'(beat_q);
  assign bbyte_end = end_byte(bent, xstate_i[page_qidx]);

  // Block j holds the top of element group j - 1 and the bottom of group j
  always_comb begin
    rblk_t low_eg;
    low_eg = beat_rblk - 1'b1;
    ring_read_idx = first_seg_q[page_qidx] + seg_idx_t'(low_eg - rblk_t'(first_eg_q[page_qidx]));
    if (burst_head.elem) begin
      ring_read_idx = burst_head.seg;
    end
    be_low  = (beat_rblk == '0) ? '0 : eg_enables(bent, bbyte_end, low_eg, mask_i[bent.mask_slot]);
    be_high = eg_enables(bent, bbyte_end, beat_rblk, mask_i[bent.mask_slot]);
  end

  // Strobe exactly the bytes of an element beat
  eg_be_t elem_strb;

  always_comb begin
    for (int b = 0; b < EG_BYTES; b++) begin
      elem_strb[b] = ((BLOCK_OFF_W + 1)'(b) >= {1'b0, burst_head.lo})
          && ((BLOCK_OFF_W + 1)'(b) < burst_head.hi);
    end
  end

  spw_lsu_rdbuf #(
      .Depth(STORE_EGS)
  ) u_ring (
      .clk_i(clk_i),
      .write_i(seg_fill_i),
      .write_idx_i(seg_fill_idx_i),
      .write_data_i(seg_fill_data_i),
      .read_idx_i(ring_read_idx),
      .read_data_o(ring_read_data)
  );

  assign beat_pair = {burst_head.elem ? ring_read_data[0] : ring_read_data[1], ring_read_data[0]};
  assign be_pair   = {be_high, be_low};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= 1'b0;
      w_o <= '0;
      beat_q <= '0;
    end else begin
      if (w_ready_i) begin
        w_valid_o <= 1'b0;
      end
      if (beat_fire) begin
        w_valid_o <= 1'b1;
        w_o.data <= EG_W'(beat_pair >> {6'(EG_BYTES) - {1'b0, boff}, 3'b000});
        w_o.strb <= burst_head.elem ? elem_strb
                                    : EG_BYTES'(be_pair >> (6'(EG_BYTES) - {1'b0, boff}));
        w_o.last <= beat_last;
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  wslot_t b_slot;
  assign b_slot = wslot_t'(b_i.id);

  spw_axi_id_tracker #(
      .Cfg(Cfg),
      .IsWrite(1'b1)
  ) u_ids (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(any_fire),
      .req_id_i(free_id),
      .resp_i(b_valid_i),
      .resp_id_i(b_i.id),
      .busy_o(wslot_busy),
      .free_valid_o(free_valid),
      .free_id_o(free_id),
      .count_o(wslot_count),
      .error_o(tracker_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      err_valid_o <= b_valid_i && b_i.resp[1];
      if (b_valid_i && b_i.resp[1]) begin
        err_o <= '0;
        err_o.valid <= 1'b1;
        err_o.is_write <= 1'b1;
        err_o.resp <= b_i.resp;
        err_o.tag <= ent_i[wslot_qidx_q[b_slot]].tag;
        err_o.addr <= {wslot_ppn_q[b_slot], wslot_pblk_q[b_slot], {BLOCK_OFF_W{1'b0}}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store completion
  // ---------------------------------------------------------------------------

  qmask_t done_ready;
  logic   done_fire;
  qmask_t done_pick;
  iid_t   done_iid;

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      rblk_t end_block;
      end_block = end_rblk(ent_i[q], xstate_i[q]);
      done_ready[q] = ent_valid_i[q] && ent_i[q].is_store && !ent_discarded_i[q] && !done_q[q]
          && xstate_i[q].reported && permit_i[ent_i[q].iid] && (bursts_q[q] == '0);
      if (ent_i[q].elem) begin
        done_ready[q] = done_ready[q] && xstate_i[q].done && !elem_open[q];
      end else begin
        done_ready[q] = done_ready[q]
            && (ent_i[q].empty || (beats_done_q[q] >= end_block - ent_i[q].rblk_lo));
      end
    end
  end

  // Oldest finished store first
  // The pick is one-hot and compares every pair at once, which keeps a priority chain of queue
  // indices off the path from the translation state. Entry p is older than q when both sit on the
  // same side of the head and p < q, or when only p is at or past the head.
  always_comb begin
    qmask_t past_head;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      past_head[q] = (qidx_t'(q) >= head_i);
    end
    done_iid = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      done_pick[q] = done_ready[q];
      for (int p = 0; p < QUEUE_DEPTH; p++) begin
        if (((p < q) && (past_head[p] || !past_head[q]))
            || ((p > q) && past_head[p] && !past_head[q])) begin
          done_pick[q] = done_pick[q] && !done_ready[p];
        end
      end
      done_iid = done_iid | (done_pick[q] ? ent_i[q].iid : '0);
    end
  end

  assign done_fire = (done_ready != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_done_valid_o <= 1'b0;
      store_done_iid_o   <= '0;
    end else begin
      store_done_valid_o <= done_fire;
      if (done_fire) begin
        store_done_iid_o <= done_iid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  // Update the per-entry counts through one adder each
  // A write and its response for the same entry in one cycle leave its count unchanged.
  qidx_t b_qidx;
  logic count_add;
  logic count_sub;
  logic count_same;
  logic [WCountW-1:0] bursts_up;
  logic [WCountW-1:0] bursts_down;
  logic page_beat;
  logic page_skip;
  rblk_t skip_blocks;
  rblk_t beats_after_beat;
  rblk_t beats_after_skip;

  assign b_qidx = wslot_qidx_q[b_slot];
  assign count_add = any_fire;
  assign count_sub = b_valid_i;
  assign count_same = count_add && count_sub && (fire_qidx == b_qidx);
  assign bursts_up = bursts_q[fire_qidx] + 1'b1;
  assign bursts_down = bursts_q[b_qidx] - 1'b1;
  assign page_beat = beat_fire && !burst_head.elem;
  assign page_skip = send_skip && srec.skip;
  assign skip_blocks = srec.end_rblk - srec.first_rblk;
  assign beats_after_skip = beats_done_q[sq] + skip_blocks;
  assign beats_after_beat = beats_done_q[page_qidx] + 1'b1
      + ((page_skip && (sq == page_qidx)) ? skip_blocks : '0);

  logic  rec_retire;
  logic  seg_free;
  qidx_t seg_head_qidx;
  rblk_t seg_head_last_use;

  assign rec_retire = rec_valid_q[rec_head_q] && rec_sent_q[rec_head_q]
      && (rec_bursts_q[rec_head_q] == '0);
  assign rec_free_o = rec_retire;

  // A buffered group is free once every beat that uses it has left
  assign seg_head_qidx = seg_qidx_q[seg_head_q];
  assign seg_head_last_use = rblk_t'(seg_eg_q[seg_head_q])
      + rblk_t'(ent_i[seg_head_qidx].base[BLOCK_OFF_W-1:0] != '0);
  // An element entry frees the groups below the one its last written element came from
  logic seg_head_used;

  always_comb begin
    seg_idx_t offset;
    offset = seg_head_q - first_seg_q[seg_head_qidx];
    if (ent_i[seg_head_qidx].elem) begin
      seg_head_used = (offset < elem_used_q[seg_head_qidx])
          || (xstate_i[seg_head_qidx].done && !elem_open[seg_head_qidx]);
    end else begin
      seg_head_used = (seg_head_last_use
                       < ent_i[seg_head_qidx].rblk_lo + beats_done_q[seg_head_qidx])
          || (xstate_i[seg_head_qidx].done
              && (ent_i[seg_head_qidx].rblk_lo + beats_done_q[seg_head_qidx]
                  >= end_rblk(ent_i[seg_head_qidx], xstate_i[seg_head_qidx])));
    end
  end

  assign seg_free = (seg_count_q != '0) && seg_filled_q[seg_head_q]
      && (ent_discarded_i[seg_head_qidx] || done_q[seg_head_qidx] || seg_head_used);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_sent_q <= '0;
      rec_bursts_q <= '0;
      rec_tail_q <= '0;
      rec_send_q <= '0;
      rec_head_q <= '0;
      send_rblk_q <= '0;
      seg_valid_q <= '0;
      seg_filled_q <= '0;
      seg_head_q <= '0;
      seg_tail_q <= '0;
      seg_count_q <= '0;
      first_seg_q <= '0;
      first_eg_q <= '0;
      seg_started_q <= '0;
      seg_fill_q <= '0;
      beats_done_q <= '0;
      bursts_q <= '0;
      elem_used_q <= '0;
      done_q <= '0;
    end else begin
      // Take a new record
      if (rec_push_i) begin
        rec_valid_q[rec_tail_q] <= 1'b1;
        rec_sent_q[rec_tail_q] <= 1'b0;
        rec_tail_q <= rec_tail_q + 1'b1;
        if (!send_active && (rec_send_q == rec_tail_q)) begin
          send_rblk_q <= rec_i.first_rblk;
        end
      end

      // Finish a record: skipped, discarded or sent in full
      if (send_skip || (send_fire && send_last)) begin
        rec_sent_q[rec_send_q] <= 1'b1;
        rec_send_q <= rec_send_q + 1'b1;
        if (rec_valid_q[rec_send_q+1'b1]) begin
          send_rblk_q <= rec_q[rec_send_q+1'b1].first_rblk;
        end else if (rec_push_i && (rec_tail_q == rec_send_q + 1'b1)) begin
          send_rblk_q <= rec_i.first_rblk;
        end
      end else if (send_fire) begin
        send_rblk_q <= send_end;
      end

      // Count bursts per record and per instruction
      for (int r = 0; r < STORE_RECS; r++) begin
        logic add;
        logic sub;
        add = send_fire && (rec_send_q == rec_idx_t'(r));
        sub = b_valid_i && !wslot_elem_q[b_slot] && (wslot_rec_q[b_slot] == rec_idx_t'(r));
        rec_bursts_q[r] <= rec_bursts_q[r] + WCountW'(add) - WCountW'(sub);
      end
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (count_add && !count_same && (fire_qidx == qidx_t'(q))) begin
          bursts_q[q] <= bursts_up;
        end
        if (count_sub && !count_same && (b_qidx == qidx_t'(q))) begin
          bursts_q[q] <= bursts_down;
        end
        if (elem_beat && (bq == qidx_t'(q))) begin
          elem_used_q[q] <= burst_head.eg_base;
        end
        if (page_beat && (page_qidx == qidx_t'(q))) begin
          beats_done_q[q] <= beats_after_beat;
        end else if (page_skip && (sq == qidx_t'(q))) begin
          beats_done_q[q] <= beats_after_skip;
        end
      end
      if (rec_retire) begin
        rec_valid_q[rec_head_q] <= 1'b0;
        rec_head_q <= rec_head_q + 1'b1;
      end

      // Store data ring
      if (seg_alloc_i) begin
        seg_valid_q[seg_tail_q] <= 1'b1;
        seg_filled_q[seg_tail_q] <= 1'b0;
        seg_tail_q <= seg_tail_q + 1'b1;
        if (!seg_started_q[seg_alloc_qidx_i]) begin
          first_seg_q[seg_alloc_qidx_i] <= seg_tail_q;
          first_eg_q[seg_alloc_qidx_i]  <= seg_alloc_eg_i;
        end
        seg_started_q[seg_alloc_qidx_i] <= 1'b1;
      end
      if (seg_fill_i) begin
        seg_filled_q[seg_fill_idx_i] <= 1'b1;
        seg_fill_q[seg_qidx_q[seg_fill_idx_i]] <= seg_fill_q[seg_qidx_q[seg_fill_idx_i]] + 1'b1;
      end
      if (seg_free) begin
        seg_valid_q[seg_head_q] <= 1'b0;
        seg_head_q <= seg_head_q + 1'b1;
      end
      seg_count_q <= seg_count_q + (SEG_IDX_W + 1)'(seg_alloc_i) - (SEG_IDX_W + 1)'(seg_free);

      done_q <= done_q | done_pick;

      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (alloc_i[q]) begin
          seg_started_q[q] <= 1'b0;
          seg_fill_q[q] <= '0;
          beats_done_q[q] <= '0;
          elem_used_q[q] <= '0;
          done_q[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_push_i) begin
      rec_q[rec_tail_q] <= rec_i;
    end
    if (seg_alloc_i) begin
      seg_qidx_q[seg_tail_q] <= seg_alloc_qidx_i;
      seg_eg_q[seg_tail_q]   <= seg_alloc_eg_i;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign done_o = done_q;

  // Count the buffered groups of each entry instead of searching the ring for it
  logic [QUEUE_DEPTH-1:0][SEG_IDX_W:0] held_q;
  logic held_same;
  logic [SEG_IDX_W:0] held_up;
  logic [SEG_IDX_W:0] held_down;

  assign held_same = seg_alloc_i && seg_free && (seg_alloc_qidx_i == seg_head_qidx);
  assign held_up   = held_q[seg_alloc_qidx_i] + 1'b1;
  assign held_down = held_q[seg_head_qidx] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (seg_alloc_i && !held_same && (seg_alloc_qidx_i == qidx_t'(q))) begin
          held_q[q] <= held_up;
        end
        if (seg_free && !held_same && (seg_head_qidx == qidx_t'(q))) begin
          held_q[q] <= held_down;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_o[q] = (bursts_q[q] != '0) || (held_q[q] != '0) || elem_open[q];
      for (int r = 0; r < STORE_RECS; r++) begin
        if (rec_valid_q[r] && (rec_q[r].qidx == qidx_t'(q))) begin
          busy_o[q] = 1'b1;
        end
      end
    end
  end

  assign idle_o = (rec_valid_q == '0) && (seg_count_q == '0) && (wslot_count == '0)
      && !aw_valid_o && !w_valid_o && burst_empty && elem_idle;

`ifndef SYNTHESIS
  qmask_t held_mismatch;
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      logic found;
      found = 1'b0;
      for (int g = 0; g < STORE_EGS; g++) begin
        if (seg_valid_q[g] && (seg_qidx_q[g] == qidx_t'(q))) begin
          found = 1'b1;
        end
      end
      held_mismatch[q] = found != (held_q[q] != '0);
    end
  end
  held_counts_match_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_mismatch == '0);
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  ids_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracker_error);
  writes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wslot_count) <= WriteSlots);
  beat_has_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> permit_i[ent_i[bq].iid]);
  burst_has_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_fire |-> permit_i[sent.iid] && !ent_discarded_i[sq] && !order_hold_i[sq]);
  one_store_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_fire |-> $onehot(done_pick));
  writes_never_compete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_ready && elem_want));

  // Check that the group end after a fault would have clipped no burst
  rel_byte_t fault_byte_end;
  rblk_t fault_eg_end;
  assign fault_byte_end = end_byte(sent, xstate_i[sq]);
  assign fault_eg_end = rblk_t'(({1'b0, fault_byte_end} + (REL_BYTE_W + 1)'(EG_BYTES - 1))
                                >> BLOCK_OFF_W);
  send_clip_ignores_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_active && !srec.skip
        |-> (fault_eg_end >= send_end) || (fault_eg_end == rblk_t'(sent.eg_end)));
  ring_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_alloc_i |-> !seg_valid_q[seg_tail_q]);
  records_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_push_i |-> rec_i.first_rblk < rec_i.end_rblk);
`endif

endmodule

// Load-store unit

module spw_lsu
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    parameter type axi_req_t = spw_if_pkg::axi_req_t,
    parameter type axi_resp_t = spw_if_pkg::axi_resp_t,
    parameter type tlb_req_t = spw_if_pkg::tlb_req_t,
    parameter type tlb_resp_t = spw_if_pkg::tlb_resp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic mem_valid_i,
    output logic mem_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Register numbers and EMUL are the sequencer's
    input mem_insn_t mem_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic report_valid_o,
    output mem_report_t report_o,
    input iid_mask_t permit_i,
    input iid_mask_t discard_i,

    output logic tlb_req_valid_o,
    input logic tlb_req_ready_i,
    output tlb_req_t tlb_req_o,
    input logic tlb_resp_valid_i,
    input tlb_resp_t tlb_resp_i,

    output axi_req_t  axi_req_o,
    input  axi_resp_t axi_resp_i,

    output ldw_count_t [WINDOW_DEPTH-1:0] ldw_count_o,
    input logic ldw_valid_i,
    output logic ldw_ready_o,
    input ldw_grant_t ldw_i,
    input logic rd_valid_i,
    output logic rd_ready_o,
    input lsu_rd_req_t rd_i,
    output logic lane_rd_valid_o,
    output raw_rd_t lane_rd_o,
    input logic [NUM_LANES-1:0] lane_rd_data_valid_i,
    input lane_word_t [NUM_LANES-1:0] lane_rd_data_i,
    output logic lane_wr_valid_o,
    output raw_wr_t [NUM_LANES-1:0] lane_wr_o,
    input lane_report_t [NUM_LANES-1:0] lane_report_i,

    output logic store_done_valid_o,
    output iid_t store_done_iid_o,
    output logic err_valid_o,
    output err_record_t err_o,
    output logic idle_o,
    output logic [5:0] store_count_o
);

  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);

  // Accept nothing in reset or in the first cycle after it
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Instruction queue
  // ---------------------------------------------------------------------------

  lsu_entry_t [QUEUE_DEPTH-1:0] ent_q;
  qmask_t valid_q;
  qmask_t discarded_q;
  qidx_t head_q;
  qidx_t tail_q;
  logic [CountW-1:0] count_q;
  qmask_t alloc;
  qmask_t finished;
  qmask_t live;
  qmask_t xlate_busy;
  qmask_t load_busy;
  qmask_t store_busy;
  qmask_t lane_rd_busy;
  qmask_t load_done;
  qmask_t store_done;
  xlate_state_t [QUEUE_DEPTH-1:0] xstate;
  logic accept;
  logic release_head;
  lsu_entry_t new_ent;
  logic mask_slot_free;
  mslot_t mask_free_slot;

  assign mem_ready_o = started_q && (32'(count_q) < QUEUE_DEPTH) && mask_slot_free;
  assign accept = mem_valid_i && mem_ready_o;
  assign alloc = accept ? (qmask_t'(1) << tail_q) : '0;
  assign finished = load_done | store_done;
  assign live = valid_q & ~discarded_q & ~finished;

  // Byte and block range of the access, relative to the base address
  always_comb begin
    logic [REL_BYTE_W-1:0] lo;
    logic [REL_BYTE_W-1:0] hi;
    new_ent.iid = mem_i.iid;
    new_ent.tag = mem_i.tag;
    new_ent.is_store = mem_i.is_store;
    new_ent.fof = (mem_i.mode == MEM_FOF);
    new_ent.mode = mem_i.mode;
    // Whole-register accesses carry their register count in nf and stay page-wise
    new_ent.elem = (mem_i.mode == MEM_STRIDED) || (mem_i.mode == MEM_INDEXED)
        || (mem_i.mode == MEM_INDEXED_ORD)
        || (((mem_i.mode == MEM_UNIT) || (mem_i.mode == MEM_FOF)) && (mem_i.nf != '0));
    new_ent.ordered = (mem_i.mode == MEM_INDEXED_ORD);
    new_ent.nf = new_ent.elem ? mem_i.nf : '0;
    new_ent.index_eew = mem_i.eew;
    new_ent.stride = mem_i.stride;
    new_ent.masked = !mem_i.vm && (mem_i.mode != MEM_WHOLE) && (mem_i.mode != MEM_MASK);
    new_ent.mask_slot = mask_free_slot;
    new_ent.empty = (mem_i.vstart >= mem_i.evl);
    new_ent.eew = (mem_i.mode == MEM_MASK) ? EW8
        : ((mem_i.mode == MEM_INDEXED) || (mem_i.mode == MEM_INDEXED_ORD)) ? mem_i.sew : mem_i.eew;
    new_ent.data_layout = mem_i.data_layout;
    new_ent.index_layout = mem_i.index_layout;
    new_ent.mask_layout = mem_i.mask_layout;
    new_ent.base = mem_i.base;
    new_ent.vstart = mem_i.vstart;
    new_ent.evl = mem_i.evl;
    lo = REL_BYTE_W'(mem_i.vstart) << new_ent.eew;
    hi = REL_BYTE_W'(mem_i.evl) << new_ent.eew;
    new_ent.byte_lo = lo;
    new_ent.byte_hi = hi;
    new_ent.rblk_lo = rel_block(mem_i.base[BLOCK_OFF_W-1:0], lo);
    new_ent.rblk_hi = rel_block_end(mem_i.base[BLOCK_OFF_W-1:0], hi);
    new_ent.eg_lo = eg_idx_t'(lo >> BLOCK_OFF_W);
    new_ent.eg_end = (EG_IDX_W + 1)'(({1'b0, hi} + (REL_BYTE_W + 1)'(EG_BYTES - 1)) >> BLOCK_OFF_W);
  end

  // Free the oldest entry once nothing refers to it
  assign release_head = valid_q[head_q] && (discarded_q[head_q] || finished[head_q])
      && !xlate_busy[head_q] && !load_busy[head_q] && !store_busy[head_q]
      && !lane_rd_busy[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      discarded_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (valid_q[q] && !finished[q] && discard_i[ent_q[q].iid]) begin
          discarded_q[q] <= 1'b1;
        end
      end
      if (release_head) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (accept) begin
        valid_q[tail_q] <= 1'b1;
        discarded_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + CountW'(accept) - CountW'(release_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ent_q[tail_q] <= new_ent;
    end
  end

  // ---------------------------------------------------------------------------
  // Order holds of element-wise accesses
  // ---------------------------------------------------------------------------

  // Element requests skip the block checks of the page records, so they wait for whole older
  // accesses instead, and page requests wait for older element-wise accesses.
  qmask_t load_open;
  qmask_t store_open;
  qmask_t elem_open;
  qmask_t elem_store_open;
  qmask_t past_head;
  qmask_t order_hold_q;
  qmask_t order_hold;

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      load_open[q] = live[q] && !ent_q[q].is_store;
      store_open[q] = live[q] && ent_q[q].is_store;
      elem_open[q] = live[q] && ent_q[q].elem;
      elem_store_open[q] = store_open[q] && ent_q[q].elem;
      past_head[q] = (qidx_t'(q) >= head_q);
    end
  end

  // Entry p is older than q when both sit on the same side of the head and p < q, or when only
  // p is at or past the head. Both sides are constant per pair, so no age compare is needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_hold_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        qmask_t older;
        qmask_t blocking;
        for (int p = 0; p < QUEUE_DEPTH; p++) begin
          if (p < q) begin
            older[p] = past_head[p] || !past_head[q];
          end else if (p > q) begin
            older[p] = past_head[p] && !past_head[q];
          end else begin
            older[p] = 1'b0;
          end
        end
        unique case ({
          ent_q[q].elem, ent_q[q].is_store
        })
          2'b10:   blocking = store_open;
          2'b11:   blocking = load_open | store_open;
          2'b01:   blocking = elem_open;
          default: blocking = elem_store_open;
        endcase
        order_hold_q[q] <= |(older & blocking);
      end
    end
  end

  assign order_hold = order_hold_q;

  // ---------------------------------------------------------------------------
  // Mask words of masked accesses
  // ---------------------------------------------------------------------------

  // Masked accesses share a few mask slots instead of one mask per queue entry. Dispatch waits
  // while every slot is taken, whether or not its instruction is masked, so that the ready does
  // not depend on the instruction offered.
  logic [MASK_SLOTS-1:0][EG_W-1:0] mask_low_q;
  logic [MASK_SLOTS-1:0][EG_W-1:0] mask_high_q;
  vmask_t [MASK_SLOTS-1:0] mask_q;
  logic [MASK_SLOTS-1:0] mask_busy_q;
  logic [QUEUE_DEPTH-1:0][1:0] mask_have_q;
  qmask_t mask_ready;
  logic mask_fill;
  qidx_t mask_fill_qidx;
  logic mask_fill_word;
  logic [EG_W-1:0] mask_fill_data;
  mslot_t mask_fill_slot;

  // Pick the lowest free slot
  always_comb begin
    mask_slot_free = 1'b0;
    mask_free_slot = '0;
    for (int m = MASK_SLOTS - 1; m >= 0; m--) begin
      if (!mask_busy_q[m]) begin
        mask_slot_free = 1'b1;
        mask_free_slot = mslot_t'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_busy_q <= '0;
    end else begin
      if (release_head && ent_q[head_q].masked) begin
        mask_busy_q[ent_q[head_q].mask_slot] <= 1'b0;
      end
      if (accept && new_ent.masked) begin
        mask_busy_q[mask_free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_have_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (alloc[q]) begin
          mask_have_q[q] <= '0;
        end else if (mask_fill && (mask_fill_qidx == qidx_t'(q))) begin
          mask_have_q[q][mask_fill_word] <= 1'b1;
        end
      end
    end
  end

  assign mask_fill_slot = ent_q[mask_fill_qidx].mask_slot;

  always_ff @(posedge clk_i) begin
    if (mask_fill && !mask_fill_word) begin
      mask_low_q[mask_fill_slot] <= mask_fill_data;
    end
    if (mask_fill && mask_fill_word) begin
      mask_high_q[mask_fill_slot] <= mask_fill_data;
    end
  end

  always_comb begin
    for (int m = 0; m < MASK_SLOTS; m++) begin
      mask_q[m] = {mask_high_q[m], mask_low_q[m]};
    end
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      mask_ready[q] = &mask_have_q[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Pipelines
  // ---------------------------------------------------------------------------

  logic load_rec_push;
  logic store_rec_push;
  page_rec_t rec;
  logic load_rec_free;
  logic store_rec_free;
  logic [LOAD_RECS-1:0] load_rec_valid;
  page_rec_t [LOAD_RECS-1:0] load_recs;
  logic [STORE_RECS-1:0] store_rec_valid;
  page_rec_t [STORE_RECS-1:0] store_recs;

  // Element records and order holds of element-wise accesses
  logic load_elem_valid;
  logic store_elem_valid;
  logic load_elem_ready;
  logic store_elem_ready;
  elem_rec_t elem_rec;
  qidx_t walk_qidx;
  qmask_t walk_left;
  logic index_valid;
  lane_word_t index_word;
  logic [1:0] index_word_sel;
  logic index_pop;

  spw_lsu_xlate #(
      .tlb_req_t (tlb_req_t),
      .tlb_resp_t(tlb_resp_t)
  ) u_xlate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_valid_i(valid_q),
      .ent_discarded_i(discarded_q),
      .ent_i(ent_q),
      .alloc_i(alloc),
      .mask_i(mask_q),
      .mask_ready_i(mask_ready),
      .state_o(xstate),
      .busy_o(xlate_busy),
      .tlb_req_valid_o(tlb_req_valid_o),
      .tlb_req_ready_i(tlb_req_ready_i),
      .tlb_req_o(tlb_req_o),
      .tlb_resp_valid_i(tlb_resp_valid_i),
      .tlb_resp_i(tlb_resp_i),
      .load_rec_push_o(load_rec_push),
      .store_rec_push_o(store_rec_push),
      .rec_o(rec),
      .load_rec_free_i(load_rec_free),
      .store_rec_free_i(store_rec_free),
      .load_elem_valid_o(load_elem_valid),
      .store_elem_valid_o(store_elem_valid),
      .elem_o(elem_rec),
      .load_elem_ready_i(load_elem_ready),
      .store_elem_ready_i(store_elem_ready),
      .walk_qidx_o(walk_qidx),
      .walk_left_o(walk_left),
      .index_valid_i(index_valid),
      .index_word_i(index_word),
      .index_word_sel_o(index_word_sel),
      .index_pop_o(index_pop),
      .report_valid_o(report_valid_o),
      .report_o(report_o)
  );

  logic [NUM_LANES-1:0] lsu_write_done;
  logic [NUM_LANES-1:0] lsu_read_done;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_done
    assign lsu_write_done[lane] = lane_report_i[lane].write_done[PORT_LSU_WR];
    assign lsu_read_done[lane]  = lane_report_i[lane].read_done[PORT_LSU_RD];
  end

  logic ar_valid;
  axi_ax_t ar;
  logic load_ldw_ready;

  assign ldw_ready_o = load_ldw_ready && started_q;
  logic load_err_valid;
  err_record_t load_err;
  logic load_idle;

  spw_lsu_load #(
      .Cfg(Cfg)
  ) u_load (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .ent_valid_i(valid_q),
      .ent_discarded_i(discarded_q),
      .ent_i(ent_q),
      .alloc_i(alloc),
      .xstate_i(xstate),
      .mask_i(mask_q),
      .mask_ready_i(mask_ready),
      .done_o(load_done),
      .busy_o(load_busy),
      .rec_push_i(load_rec_push),
      .elem_valid_i(load_elem_valid),
      .elem_ready_o(load_elem_ready),
      .elem_i(elem_rec),
      .order_hold_i(order_hold),
      .rec_i(rec),
      .rec_free_o(load_rec_free),
      .rec_valid_o(load_rec_valid),
      .rec_o(load_recs),
      .store_rec_valid_i(store_rec_valid),
      .store_rec_i(store_recs),
      .ar_valid_o(ar_valid),
      .ar_o(ar),
      .ar_ready_i(axi_resp_i.ar_ready),
      .r_valid_i(axi_resp_i.r_valid && started_q),
      .r_i(axi_resp_i.r),
      .new_load_i(accept && !mem_i.is_store),
      .new_iid_i(mem_i.iid),
      .ldw_count_o(ldw_count_o),
      .ldw_valid_i(ldw_valid_i && started_q),
      .ldw_ready_o(load_ldw_ready),
      .ldw_i(ldw_i),
      .lane_wr_valid_o(lane_wr_valid_o),
      .lane_wr_o(lane_wr_o),
      .write_done_i(lsu_write_done),
      .err_valid_o(load_err_valid),
      .err_o(load_err),
      .idle_o(load_idle)
  );

  logic seg_room;
  seg_idx_t seg_tail;
  logic seg_alloc;
  qidx_t seg_alloc_qidx;
  eg_idx_t seg_alloc_eg;
  logic seg_fill;
  seg_idx_t seg_fill_idx;
  logic [EG_W-1:0] seg_fill_data;
  logic lane_rd_idle;
  logic index_room;
  logic index_alloc;
  qidx_t index_alloc_qidx;
  logic index_fill;
  logic [EG_W-1:0] index_fill_data;
  qmask_t lane_read_busy;
  qmask_t index_busy;

  assign lane_rd_busy = lane_read_busy | index_busy;

  spw_lsu_index_buf u_index_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .room_o(index_room),
      .alloc_i(index_alloc),
      .alloc_qidx_i(index_alloc_qidx),
      .fill_i(index_fill),
      .fill_data_i(index_fill_data),
      .walk_qidx_i(walk_qidx),
      .word_sel_i(index_word_sel),
      .head_valid_o(index_valid),
      .head_word_o(index_word),
      .pop_i(index_pop),
      .drop_i(walk_left | discarded_q),
      .busy_o(index_busy)
  );

  spw_lsu_lane_rd u_lane_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(started_q),
      .ent_live_i(live),
      .ent_i(ent_q),
      .busy_o(lane_read_busy),
      .rd_valid_i(rd_valid_i),
      .rd_ready_o(rd_ready_o),
      .rd_i(rd_i),
      .lane_rd_valid_o(lane_rd_valid_o),
      .lane_rd_o(lane_rd_o),
      .lane_rd_data_valid_i(lane_rd_data_valid_i),
      .lane_rd_data_i(lane_rd_data_i),
      .read_done_i(lsu_read_done),
      .seg_room_i(seg_room),
      .seg_tail_i(seg_tail),
      .seg_alloc_o(seg_alloc),
      .seg_alloc_qidx_o(seg_alloc_qidx),
      .seg_alloc_eg_o(seg_alloc_eg),
      .seg_fill_o(seg_fill),
      .seg_fill_idx_o(seg_fill_idx),
      .seg_fill_data_o(seg_fill_data),
      .index_room_i(index_room),
      .index_alloc_o(index_alloc),
      .index_alloc_qidx_o(index_alloc_qidx),
      .index_fill_o(index_fill),
      .index_fill_data_o(index_fill_data),
      .mask_fill_o(mask_fill),
      .mask_fill_qidx_o(mask_fill_qidx),
      .mask_fill_word_o(mask_fill_word),
      .mask_fill_data_o(mask_fill_data),
      .idle_o(lane_rd_idle)
  );

  logic aw_valid;
  axi_ax_t aw;
  logic w_valid;
  axi_w_t w;
  logic store_err_valid;
  err_record_t store_err;
  logic store_idle;

  spw_lsu_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .ent_valid_i(valid_q),
      .ent_discarded_i(discarded_q),
      .ent_i(ent_q),
      .alloc_i(alloc),
      .xstate_i(xstate),
      .mask_i(mask_q),
      .mask_ready_i(mask_ready),
      .permit_i(permit_i),
      .done_o(store_done),
      .busy_o(store_busy),
      .rec_push_i(store_rec_push),
      .elem_valid_i(store_elem_valid),
      .elem_ready_o(store_elem_ready),
      .elem_i(elem_rec),
      .order_hold_i(order_hold),
      .rec_i(rec),
      .rec_free_o(store_rec_free),
      .rec_valid_o(store_rec_valid),
      .rec_o(store_recs),
      .load_rec_valid_i(load_rec_valid),
      .load_rec_i(load_recs),
      .seg_room_o(seg_room),
      .seg_tail_o(seg_tail),
      .seg_alloc_i(seg_alloc),
      .seg_alloc_qidx_i(seg_alloc_qidx),
      .seg_alloc_eg_i(seg_alloc_eg),
      .seg_fill_i(seg_fill),
      .seg_fill_idx_i(seg_fill_idx),
      .seg_fill_data_i(seg_fill_data),
      .aw_valid_o(aw_valid),
      .aw_o(aw),
      .aw_ready_i(axi_resp_i.aw_ready),
      .w_valid_o(w_valid),
      .w_o(w),
      .w_ready_i(axi_resp_i.w_ready),
      .b_valid_i(axi_resp_i.b_valid && started_q),
      .b_i(axi_resp_i.b),
      .store_done_valid_o(store_done_valid_o),
      .store_done_iid_o(store_done_iid_o),
      .err_valid_o(store_err_valid),
      .err_o(store_err),
      .idle_o(store_idle)
  );

  // ---------------------------------------------------------------------------
  // AXI manager port
  // ---------------------------------------------------------------------------

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.aw = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w = w;
    axi_req_o.w_valid = w_valid;
    axi_req_o.r_ready = started_q;
    axi_req_o.b_ready = started_q;
  end

  // ---------------------------------------------------------------------------
  // Errors and status
  // ---------------------------------------------------------------------------

  // Merge read and write errors
  // Both in one cycle leave as one event with the read error and overflow set, which the error
  // record cannot tell apart from two events in a row.
  always_comb begin
    err_valid_o = load_err_valid || store_err_valid;
    err_o = load_err_valid ? load_err : store_err;
    err_o.overflow = load_err_valid && store_err_valid;
  end

  always_comb begin
    store_count_o = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      store_count_o = store_count_o + 6'(valid_q[q] && ent_q[q].is_store && !discarded_q[q]
                                         && !store_done[q]);
    end
  end

  assign idle_o = (count_q == '0) && load_idle && store_idle && lane_rd_idle && !err_valid_o;

`ifndef SYNTHESIS
  // Every request gets exactly one response
  logic [5:0] reads_q;
  logic [4:0] writes_q;
  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  assign ar_fire = axi_req_o.ar_valid && axi_resp_i.ar_ready;
  assign aw_fire = axi_req_o.aw_valid && axi_resp_i.aw_ready;
  assign r_fire  = axi_resp_i.r_valid && axi_req_o.r_ready && axi_resp_i.r.last;
  assign b_fire  = axi_resp_i.b_valid && axi_req_o.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= reads_q + 6'(ar_fire) - 6'(r_fire);
      writes_q <= writes_q + 5'(aw_fire) - 5'(b_fire);
    end
  end

  read_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> reads_q != '0 || ar_fire);
  write_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> writes_q != '0 || aw_fire);
  reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_q) <= Cfg.read_slots);
  writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(writes_q) <= Cfg.write_slots);
  idle_means_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> reads_q == '0 && writes_q == '0);
  ready_held_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !mem_ready_o && !rd_ready_o && !ldw_ready_o && !axi_req_o.ar_valid && !axi_req_o.aw_valid
                && !axi_req_o.w_valid);
  merged_error_is_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_o.overflow |-> !err_o.is_write);
  store_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_count_o <= 6'(QUEUE_DEPTH));
  qmask_t same_iid;
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      same_iid[q] = live[q] && (ent_q[q].iid == mem_i.iid);
    end
  end
  qmask_t mask_slot_lost;
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      mask_slot_lost[q] = valid_q[q] && ent_q[q].masked && !mask_busy_q[ent_q[q].mask_slot];
    end
  end
  masked_entries_own_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_slot_lost == '0);
  one_entry_per_iid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> same_iid == '0);
  // Dispatch decodes only the seven named modes, so code 7 never reaches the queue
  known_memory_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_valid_i |-> mem_i.mode inside {MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_INDEXED_ORD,
                                       MEM_WHOLE, MEM_MASK, MEM_FOF});
`endif

endmodule

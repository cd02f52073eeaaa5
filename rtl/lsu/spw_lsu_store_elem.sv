// LSU element store queue

module spw_lsu_store_elem
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_lsu_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg,
    localparam int unsigned WriteSlots = Cfg.write_slots,
    localparam int unsigned BeatIdxW = $clog2(Cfg.max_burst_beats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction queue
    input lsu_entry_t [QUEUE_DEPTH-1:0] ent_i,
    input qmask_t ent_discarded_i,
    input qmask_t alloc_i,
    input iid_mask_t permit_i,
    input qmask_t order_hold_i,
    output qmask_t open_o,

    // Element records from translation
    input logic elem_valid_i,
    output logic elem_ready_o,
    input elem_rec_t elem_i,

    // Store data buffer progress per entry
    input seg_idx_t [QUEUE_DEPTH-1:0] first_seg_i,
    input logic [QUEUE_DEPTH-1:0][SEG_IDX_W+1:0] seg_fill_i,
    input qmask_t writes_idle_i,

    // Outstanding writes
    input logic [WriteSlots-1:0] slot_busy_i,
    input logic [WriteSlots-1:0][PPN_W-1:0] slot_ppn_i,
    input pblk_t [WriteSlots-1:0] slot_pblk_i,
    input logic [WriteSlots-1:0][BeatIdxW:0] slot_beats_i,
    input logic [WriteSlots-1:0][BLOCK_OFF_W-1:0] slot_lo_i,
    input logic [WriteSlots-1:0][BLOCK_OFF_W:0] slot_hi_i,

    // Write at the head of the queue
    output logic want_o,
    output qidx_t job_qidx_o,
    output pblock_t job_block_o,
    output logic [BLOCK_OFF_W-1:0] job_lo_o,
    output logic [BLOCK_OFF_W:0] job_hi_o,
    output logic [BLOCK_OFF_W-1:0] job_rotate_o,
    output seg_idx_t job_seg_o,
    output seg_idx_t job_eg_base_o,
    input logic fire_i,

    // Element beats leaving on W
    input logic  beat_i,
    input qidx_t beat_qidx_i,

    output logic idle_o
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned OpenW = 4;
  // Blocks of outstanding writes are compared on their page offset and the low page number bits
  // only. A match of two different pages makes the element wait for a response, which costs
  // time but never order, and saves most of the compare.
  localparam int unsigned CheckPpnW = 8;

  typedef struct packed {
    qidx_t qidx;
    logic skip;
    pblock_t block;
    logic [BLOCK_OFF_W-1:0] lo;
    logic [BLOCK_OFF_W:0] hi;
    logic [BLOCK_OFF_W-1:0] rotate;
    seg_idx_t eg_base;
    logic [2:0] field;
  } job_t;

  job_t job_in;
  job_t job;
  logic accept;
  logic job_full;
  logic job_empty;
  logic job_pop;
  logic drop;
  logic data_ready;
  logic write_wait;
  seg_idx_t job_offset;

  assign elem_ready_o = !job_full;
  assign accept = elem_valid_i && !job_full;

  // Locate the element in the store data buffer
  // Groups arrive as EG j of every field, then EG j + 1, from the group holding vstart on, so
  // the element of field f in group j sits (j - first) * (nf + 1) + f places after the entry's
  // first group.
  always_comb begin
    ew_e eew;
    logic [REL_BYTE_W-1:0] byte_pos;
    eg_idx_t group;
    eg_idx_t relative;
    logic [3:0] fields;
    logic [BLOCK_OFF_W:0] size;
    eew = ent_i[elem_i.qidx].eew;
    byte_pos = REL_BYTE_W'(elem_i.elem) << eew;
    group = eg_idx_t'(byte_pos >> BLOCK_OFF_W);
    relative = group - ent_i[elem_i.qidx].eg_lo;
    fields = {1'b0, ent_i[elem_i.qidx].nf} + 4'd1;
    size = (BLOCK_OFF_W + 1)'(1) << eew;
    job_in.qidx = elem_i.qidx;
    job_in.skip = elem_i.skip;
    job_in.block = elem_i.paddr[PADDR_W-1:BLOCK_OFF_W];
    job_in.lo = elem_i.paddr[BLOCK_OFF_W-1:0];
    job_in.hi = {1'b0, elem_i.paddr[BLOCK_OFF_W-1:0]} + size;
    job_in.rotate = elem_i.paddr[BLOCK_OFF_W-1:0] - byte_pos[BLOCK_OFF_W-1:0];
    job_in.eg_base = SEG_IDX_W'(relative * fields);
    job_in.field = elem_i.field;
  end

  spw_fifo #(
      .data_t(job_t),
      .Depth (JobDepth)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (accept),
      .data_i (job_in),
      .full_o (job_full),
      .pop_i  (job_pop),
      .data_o (job),
      .empty_o(job_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Check the head element
  assign drop = !job_empty && (job.skip || ent_discarded_i[job.qidx]);
  assign job_offset = job.eg_base + SEG_IDX_W'(job.field);
  assign data_ready = seg_fill_i[job.qidx] > (SEG_IDX_W + 2)'(job_offset);

  always_comb begin
    write_wait = 1'b0;
    for (int s = 0; s < WriteSlots; s++) begin
      logic [PBLK_W:0] first;
      logic [PBLK_W:0] last;
      first = {1'b0, slot_pblk_i[s]};
      last  = first + (PBLK_W + 1)'(slot_beats_i[s]);
      if (slot_busy_i[s] && (slot_ppn_i[s][CheckPpnW-1:0] == job.block[PBLK_W+:CheckPpnW])
          && ({1'b0, job.block[PBLK_W-1:0]} >= first) && ({1'b0, job.block[PBLK_W-1:0]} < last)
          && ({1'b0, job.lo} < slot_hi_i[s]) && ({1'b0, slot_lo_i[s]} < job.hi)) begin
        write_wait = 1'b1;
      end
    end
  end

  assign want_o = !job_empty && !drop && permit_i[ent_i[job.qidx].iid] && !order_hold_i[job.qidx]
      && data_ready && !write_wait && (!ent_i[job.qidx].ordered || writes_idle_i[job.qidx]);
  assign job_pop = drop || fire_i;

  assign job_qidx_o = job.qidx;
  assign job_block_o = job.block;
  assign job_lo_o = job.lo;
  assign job_hi_o = job.hi;
  assign job_rotate_o = job.rotate;
  assign job_seg_o = first_seg_i[job.qidx] + job_offset;
  assign job_eg_base_o = job.eg_base;

  // Count the records of each entry until they are dropped or written
  logic [QUEUE_DEPTH-1:0][OpenW-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        logic add;
        logic drop_one;
        logic write_one;
        add = accept && (elem_i.qidx == qidx_t'(q));
        drop_one = drop && (job.qidx == qidx_t'(q));
        write_one = beat_i && (beat_qidx_i == qidx_t'(q));
        if (alloc_i[q]) begin
          open_q[q] <= '0;
        end else begin
          open_q[q] <= open_q[q] + OpenW'(add) - OpenW'(drop_one) - OpenW'(write_one);
        end
      end
    end
  end

  // A record in its accept cycle already counts as open
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      open_o[q] = (open_q[q] != '0) || (accept && (elem_i.qidx == qidx_t'(q)));
    end
  end

  assign idle_o = job_empty;

`ifndef SYNTHESIS
  fire_has_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> want_o);
  fire_has_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i |-> permit_i[ent_i[job.qidx].iid] && !order_hold_i[job.qidx]);
  open_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> open_q[elem_i.qidx] != '1);
  records_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !elem_i.skip |-> job_in.hi <= (BLOCK_OFF_W + 1)'(EG_BYTES));
  ordered_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_i && ent_i[job.qidx].ordered |-> writes_idle_i[job.qidx]);
`endif

endmodule

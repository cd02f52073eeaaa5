// Sequencer and instruction window

module spw_sequencer
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_seq_pkg::*;
#(
    parameter spw_cfg_t Cfg = SpwDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic insn_valid_i,
    output logic insn_ready_o,
    input vinsn_t insn_i,
    input iid_mask_t permit_i,
    input iid_mask_t discard_i,
    output logic complete_valid_o,
    output complete_t complete_o,

    // Lane micro-ops
    output logic fma_uop_valid_o,
    output uop_t fma_uop_o,
    output logic fpu_uop_valid_o,
    output uop_t fpu_uop_o,
    output logic int_uop_valid_o,
    output uop_t int_uop_o,
    input lane_report_t [NUM_LANES-1:0] lane_report_i,

    // Load-store unit
    input ldw_count_t [WINDOW_DEPTH-1:0] ldw_count_i,
    output logic ldw_valid_o,
    input logic ldw_ready_i,
    output ldw_grant_t ldw_o,
    output logic lsu_rd_valid_o,
    input logic lsu_rd_ready_i,
    output lsu_rd_req_t lsu_rd_o,
    input logic store_done_valid_i,
    input iid_t store_done_iid_i,

    // Permute unit
    output logic xln_valid_o,
    input logic xln_ready_i,
    output vinsn_t xln_o,
    input logic xln_done_valid_i,
    input iid_t xln_done_iid_i,
    input logic [EG_IDX_W:0] xln_done_words_i,
    input fflags_t xln_done_fflags_i
);

  localparam int unsigned NumVec = 3;
  localparam int unsigned VecFma = 0;
  localparam int unsigned VecFpu = 1;
  localparam int unsigned VecInt = 2;
  localparam int unsigned NumClear = 4;
  localparam int unsigned ClearMem = 3;
  localparam int unsigned PortW = $clog2(NumClear);
  localparam int unsigned NumQuery = 7;
  localparam int unsigned QueryLoadRead = 3;
  localparam int unsigned QueryXlane = 6;
  localparam logic [NumQuery-1:0] QueryReadB = 7'b100_0111;
  localparam logic [NumQuery-1:0] QueryV0 = 7'b100_0111;
  localparam logic [NumQuery-1:0] QueryWrite = 7'b110_0111;
  localparam int unsigned NumSpans = 3;
  localparam int unsigned OutW = 5;

  // Input stage
  logic in_valid_q;
  entry_t in_entry_q;
  logic in_store_done_q;
  logic store_done_live;
  logic store_done_early;
  iid_t in_iid;
  logic alloc;
  entry_spans_t alloc_spans;

  // Window
  entry_state_e state_q[WINDOW_DEPTH];
  entry_t [WINDOW_DEPTH-1:0] entry_q;
  iid_mask_t issue_fin_q;
  iid_mask_t read_issue_fin_q;
  iid_mask_t read_fin_q;
  iid_mask_t write_fin_q;
  iid_mask_t store_done_q;
  iid_mask_t xlane_done_q;
  logic [WINDOW_DEPTH-1:0][OutW-1:0] reads_out_q;
  logic read_count_q;
  iid_t read_count_iid_q;
  iid_mask_t reads_idle;
  fflags_t [WINDOW_DEPTH-1:0] fflags_q;
  iid_mask_t vxsat_q;
  iid_t last_alloc_q;
  iid_t start;

  iid_mask_t live;
  iid_mask_t finished;
  iid_mask_t drop;
  iid_mask_t store_stop;
  iid_mask_t load_reads_done;
  iid_mask_t unit_fma;
  iid_mask_t unit_fpu;
  iid_mask_t unit_int;
  iid_mask_t unit_load;
  iid_mask_t unit_store;
  iid_mask_t unit_xlane;

  // Streams
  iid_mask_t [NumVec-1:0] vec_cand;
  logic [NumVec-1:0] vec_mask_want;
  logic [NumVec-1:0] vec_mask_grant;
  logic [NumVec-1:0] vec_uop_valid;
  uop_t [NumVec-1:0] vec_uop;
  logic [NumVec-1:0][NUM_LANES-1:0] vec_read_done;
  logic [NumVec-1:0][NUM_LANES-1:0] vec_write_done;
  fflags_t [NumVec-1:0][NUM_LANES-1:0] vec_fflags;
  logic [NumVec-1:0][NUM_LANES-1:0] vec_vxsat;
  logic [NumVec-1:0] vec_issue_valid;
  iid_t [NumVec-1:0] vec_issue_iid;
  logic [NumVec-1:0] vec_issue_last;
  logic [NumVec-1:0] vec_read_retire;
  iid_t [NumVec-1:0] vec_read_retire_iid;
  logic [NumVec-1:0] vec_read_retire_last;
  logic [NumVec-1:0][1:0] vec_read_clear_set;
  word_idx_t [NumVec-1:0][1:0] vec_read_clear_lo;
  logic [NumVec-1:0] vec_write_retire;
  iid_t [NumVec-1:0] vec_write_retire_iid;
  logic [NumVec-1:0] vec_write_retire_last;
  logic [NumVec-1:0] vec_write_clear_set;
  word_idx_t [NumVec-1:0] vec_write_clear_lo;
  fflags_t [NumVec-1:0] vec_write_fflags;
  logic [NumVec-1:0] vec_write_vxsat;

  logic mem_read_issue_valid;
  iid_t mem_read_issue_iid;
  logic mem_read_issue_last;
  logic mem_read_cancel_valid;
  iid_t mem_read_cancel_iid;
  logic mem_write_issue_valid;
  iid_t mem_write_issue_iid;
  logic mem_write_issue_last;
  logic mem_read_retire;
  iid_t mem_read_retire_iid;
  logic mem_read_retire_last;
  logic mem_read_clear_set;
  word_idx_t mem_read_clear_lo;
  logic mem_write_retire;
  iid_t mem_write_retire_iid;
  logic mem_write_retire_last;
  logic mem_write_clear_set;
  word_idx_t mem_write_clear_lo;
  logic [NUM_LANES-1:0] lsu_read_done;
  logic [NUM_LANES-1:0] lsu_write_done;
  logic [NUM_LANES-1:0] xln_write_done;

  logic xlane_send_valid;
  iid_t xlane_send_iid;
  logic xlane_finish_valid;
  iid_t xlane_finish_iid;

  // Scoreboard
  logic [NumSpans-1:0] alloc_span_valid;
  word_idx_t [NumSpans-1:0] alloc_span_lo;
  word_idx_t [NumSpans-1:0] alloc_span_hi;
  logic [NumClear-1:0] write_clear_valid;
  iid_t [NumClear-1:0] write_clear_id;
  logic [NumClear-1:0] write_clear_last;
  logic [NumClear-1:0] write_clear_set;
  word_idx_t [NumClear-1:0] write_clear_lo;
  logic [NumClear-1:0] read_clear_valid;
  iid_t [NumClear-1:0] read_clear_id;
  logic [NumClear-1:0] read_clear_last;
  logic [NumClear-1:0][1:0] read_clear_set;
  word_idx_t [NumClear-1:0][1:0] read_clear_lo;
  sb_query_t [NumQuery-1:0] query;
  logic [NumQuery-1:0] query_valid;
  iid_t [NumQuery-1:0] query_id;
  logic [NumQuery-1:0][1:0] query_read_valid;
  word_idx_t [NumQuery-1:0][1:0] query_read_lo;
  word_idx_t [NumQuery-1:0][1:0] query_read_hi;
  logic [NumQuery-1:0] query_v0;
  logic [NumQuery-1:0] query_write_valid;
  word_idx_t [NumQuery-1:0] query_write_lo;
  word_idx_t [NumQuery-1:0] query_write_hi;
  logic [NumQuery-1:0] query_block;
  logic [WINDOW_DEPTH-1:0][PortW-1:0] write_port;

  // Mask accumulator and completion
  logic mask_owner_valid_q;
  iid_t mask_owner_q;
  iid_mask_t mask_waiting;
  logic [0:0] mask_turn_valid;
  iid_t [0:0] mask_turn;
  logic mask_turn_valid_q;
  iid_t mask_turn_q;
  logic complete_pick;
  iid_t complete_iid;
  logic [NumVec-1:0] fast_finish;
  logic complete_fast;
  logic [$clog2(NumVec)-1:0] complete_fast_stream;
  iid_mask_t [NumVec-1:0] vec_last_uop;
  iid_mask_t vec_issue_fin;

  // Take instructions into the input stage
  assign in_iid = in_entry_q.insn.iid;
  assign alloc = in_valid_q && (state_q[in_iid] == ENTRY_FREE) && !discard_i[in_iid];
  assign insn_ready_o = !in_valid_q || alloc || discard_i[in_iid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (insn_valid_i && insn_ready_o) begin
      in_valid_q <= !discard_i[insn_i.iid];
    end else if (alloc || discard_i[in_iid]) begin
      in_valid_q <= 1'b0;
    end
  end

  // Keep a store_done that arrives before its store has an entry
  assign store_done_live = store_done_valid_i && live[store_done_iid_i]
      && unit_store[store_done_iid_i];
  assign store_done_early = store_done_valid_i && !store_done_live && in_valid_q
      && (store_done_iid_i == in_iid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_store_done_q <= 1'b0;
    end else if (insn_valid_i && insn_ready_o) begin
      in_store_done_q <= 1'b0;
    end else if (store_done_early) begin
      in_store_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insn_valid_i && insn_ready_o) begin
      in_entry_q <= make_entry(insn_i);
    end
  end

  assign alloc_spans = entry_spans(in_entry_q);
  assign start = last_alloc_q + 1'b1;

  // Classify the entries
  always_comb begin
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      live[e] = (state_q[e] == ENTRY_LIVE);
      unit_fma[e] = (entry_q[e].insn.unit == UNIT_FMA);
      unit_fpu[e] = (entry_q[e].insn.unit == UNIT_FPU);
      unit_int[e] = (entry_q[e].insn.unit == UNIT_INT);
      unit_load[e] = (entry_q[e].insn.unit == UNIT_LOAD);
      unit_store[e] = (entry_q[e].insn.unit == UNIT_STORE);
      unit_xlane[e] = (entry_q[e].insn.unit == UNIT_XLANE);
      unique case (entry_q[e].insn.unit)
        UNIT_FMA, UNIT_FPU, UNIT_INT:
        finished[e] = live[e] && (entry_q[e].empty || (read_fin_q[e] && write_fin_q[e]));
        UNIT_LOAD:
        finished[e] = live[e] && (entry_q[e].empty
            || (read_issue_fin_q[e] && reads_idle[e] && write_fin_q[e]));
        UNIT_STORE: finished[e] = live[e] && store_done_q[e] && reads_idle[e];
        UNIT_XLANE: finished[e] = live[e] && xlane_done_q[e];
        default: finished[e] = live[e];
      endcase
      // Only the lane streams and the load stream clear write spans
      unique case (entry_q[e].insn.unit)
        UNIT_FPU: write_port[e] = PortW'(VecFpu);
        UNIT_INT: write_port[e] = PortW'(VecInt);
        UNIT_LOAD: write_port[e] = PortW'(ClearMem);
        default: write_port[e] = PortW'(VecFma);
      endcase
    end
  end

  assign vec_cand[VecFma] = live & unit_fma & ~issue_fin_q;
  assign vec_cand[VecFpu] = live & unit_fpu & ~issue_fin_q;
  assign vec_cand[VecInt] = live & unit_int & ~issue_fin_q;
  assign drop = ~live | finished | discard_i;
  assign store_stop = store_done_q;

  // Count an issued LSU read one cycle later, which keeps the count off the scoreboard path.
  // Until then the read is still outstanding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= 1'b0;
      read_count_iid_q <= '0;
    end else begin
      read_count_q <= mem_read_issue_valid;
      read_count_iid_q <= mem_read_issue_iid;
    end
  end

  always_comb begin
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      reads_idle[e] = (reads_out_q[e] == '0) && !(read_count_q && (read_count_iid_q == iid_t'(e)));
      load_reads_done[e] = read_issue_fin_q[e] && reads_idle[e];
    end
  end

  // Route the lane reports
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      vec_read_done[VecFma][l] = lane_report_i[l].read_done[PORT_FMA];
      vec_write_done[VecFma][l] = lane_report_i[l].write_done[PORT_FMA];
      vec_fflags[VecFma][l] = lane_report_i[l].fma_fflags;
      vec_vxsat[VecFma][l] = 1'b0;
      vec_read_done[VecFpu][l] = lane_report_i[l].read_done[PORT_FPU];
      vec_write_done[VecFpu][l] = lane_report_i[l].write_done[PORT_FPU];
      vec_fflags[VecFpu][l] = lane_report_i[l].fpu_fflags;
      vec_vxsat[VecFpu][l] = 1'b0;
      vec_read_done[VecInt][l] = lane_report_i[l].read_done[PORT_INT];
      vec_write_done[VecInt][l] = lane_report_i[l].write_done[PORT_INT];
      vec_fflags[VecInt][l] = '0;
      vec_vxsat[VecInt][l] = lane_report_i[l].int_vxsat;
      lsu_read_done[l] = lane_report_i[l].read_done[PORT_LSU_RD];
      lsu_write_done[l] = lane_report_i[l].write_done[PORT_LSU_WR];
      xln_write_done[l] = lane_report_i[l].write_done[PORT_XLN_WR];
    end
  end

  // Hand the mask accumulator out in program order. A younger mask instruction that took it
  // first could wait on an older one that needs it, and neither would finish.
  always_comb begin
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      mask_waiting[e] = live[e] && (unit_fma[e] || unit_fpu[e] || unit_int[e])
          && entry_q[e].insn.mask_dst && !entry_q[e].empty && !finished[e];
    end
  end

  spw_seq_pick #(
      .Entries(WINDOW_DEPTH),
      .NumPick(1)
  ) u_mask_turn (
      .cand_i (mask_waiting),
      .start_i(start),
      .valid_o(mask_turn_valid),
      .id_o   (mask_turn)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_turn_valid_q <= 1'b0;
      mask_turn_q <= '0;
    end else begin
      mask_turn_valid_q <= mask_turn_valid[0];
      mask_turn_q <= mask_turn[0];
    end
  end

  always_comb begin
    for (int s = 0; s < NumVec; s++) begin
      vec_mask_grant[s] = !mask_owner_valid_q && vec_mask_want[s] && mask_turn_valid_q
          && (vec_issue_iid[s] == mask_turn_q);
    end
  end

  for (genvar s = 0; s < NumVec; s++) begin : g_vec
    spw_seq_vec_stream u_stream (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .cand_i             (vec_cand[s]),
        .start_i            (start),
        .entry_i            (entry_q),
        .permit_i           (permit_i),
        .discard_i          (discard_i),
        .mask_want_o        (vec_mask_want[s]),
        .mask_grant_i       (vec_mask_grant[s]),
        .mask_owner_valid_i (mask_owner_valid_q),
        .mask_owner_i       (mask_owner_q),
        .query_o            (query[s]),
        .block_i            (query_block[s]),
        .uop_valid_o        (vec_uop_valid[s]),
        .uop_o              (vec_uop[s]),
        .read_done_i        (vec_read_done[s]),
        .write_done_i       (vec_write_done[s]),
        .fflags_i           (vec_fflags[s]),
        .vxsat_i            (vec_vxsat[s]),
        .issue_valid_o      (vec_issue_valid[s]),
        .issue_iid_o        (vec_issue_iid[s]),
        .issue_last_o       (vec_issue_last[s]),
        .read_retire_o      (vec_read_retire[s]),
        .read_retire_iid_o  (vec_read_retire_iid[s]),
        .read_retire_last_o (vec_read_retire_last[s]),
        .read_clear_set_o   (vec_read_clear_set[s]),
        .read_clear_lo_o    (vec_read_clear_lo[s]),
        .write_retire_o     (vec_write_retire[s]),
        .write_retire_iid_o (vec_write_retire_iid[s]),
        .write_retire_last_o(vec_write_retire_last[s]),
        .write_clear_set_o  (vec_write_clear_set[s]),
        .write_clear_lo_o   (vec_write_clear_lo[s]),
        .write_fflags_o     (vec_write_fflags[s]),
        .write_vxsat_o      (vec_write_vxsat[s])
    );
  end

  assign fma_uop_valid_o = vec_uop_valid[VecFma];
  assign fma_uop_o = vec_uop[VecFma];
  assign fpu_uop_valid_o = vec_uop_valid[VecFpu];
  assign fpu_uop_o = vec_uop[VecFpu];
  assign int_uop_valid_o = vec_uop_valid[VecInt];
  assign int_uop_o = vec_uop[VecInt];

  spw_seq_mem_stream u_mem (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .load_read_cand_i   (live & unit_load & ~read_issue_fin_q),
      .store_read_cand_i  (live & unit_store & ~read_issue_fin_q),
      .load_write_cand_i  (live & unit_load & ~issue_fin_q),
      .alloc_valid_i      (alloc),
      .alloc_iid_i        (in_iid),
      .entry_i            (entry_q),
      .permit_i           (permit_i),
      .discard_i          (discard_i),
      .store_stop_i       (store_stop),
      .load_reads_done_i  (load_reads_done),
      .query_o            (query[QueryLoadRead+:3]),
      .block_i            (query_block[QueryLoadRead+:3]),
      .ldw_count_i        (ldw_count_i),
      .ldw_valid_o        (ldw_valid_o),
      .ldw_ready_i        (ldw_ready_i),
      .ldw_o              (ldw_o),
      .lsu_rd_valid_o     (lsu_rd_valid_o),
      .lsu_rd_ready_i     (lsu_rd_ready_i),
      .lsu_rd_o           (lsu_rd_o),
      .read_done_i        (lsu_read_done),
      .write_done_i       (lsu_write_done),
      .read_issue_valid_o (mem_read_issue_valid),
      .read_issue_iid_o   (mem_read_issue_iid),
      .read_issue_last_o  (mem_read_issue_last),
      .read_cancel_valid_o(mem_read_cancel_valid),
      .read_cancel_iid_o  (mem_read_cancel_iid),
      .write_issue_valid_o(mem_write_issue_valid),
      .write_issue_iid_o  (mem_write_issue_iid),
      .write_issue_last_o (mem_write_issue_last),
      .read_retire_o      (mem_read_retire),
      .read_retire_iid_o  (mem_read_retire_iid),
      .read_retire_last_o (mem_read_retire_last),
      .read_clear_set_o   (mem_read_clear_set),
      .read_clear_lo_o    (mem_read_clear_lo),
      .write_retire_o     (mem_write_retire),
      .write_retire_iid_o (mem_write_retire_iid),
      .write_retire_last_o(mem_write_retire_last),
      .write_clear_set_o  (mem_write_clear_set),
      .write_clear_lo_o   (mem_write_clear_lo)
  );

  spw_seq_xlane_stream u_xlane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_i          (live & unit_xlane & ~issue_fin_q),
      .start_i         (start),
      .entry_i         (entry_q),
      .permit_i        (permit_i),
      .discard_i       (discard_i),
      .query_o         (query[QueryXlane]),
      .block_i         (query_block[QueryXlane]),
      .xln_valid_o     (xln_valid_o),
      .xln_ready_i     (xln_ready_i),
      .xln_o           (xln_o),
      .xln_done_valid_i(xln_done_valid_i),
      .xln_done_iid_i  (xln_done_iid_i),
      .xln_done_words_i(xln_done_words_i),
      .write_done_i    (xln_write_done),
      .send_valid_o    (xlane_send_valid),
      .send_iid_o      (xlane_send_iid),
      .finish_valid_o  (xlane_finish_valid),
      .finish_iid_o    (xlane_finish_iid)
  );

  // Collect progress for the scoreboard
  always_comb begin
    for (int s = 0; s < NumVec; s++) begin
      write_clear_valid[s] = vec_write_retire[s];
      write_clear_id[s] = vec_write_retire_iid[s];
      write_clear_last[s] = vec_write_retire_last[s];
      write_clear_set[s] = vec_write_clear_set[s];
      write_clear_lo[s] = vec_write_clear_lo[s];
      read_clear_valid[s] = vec_read_retire[s];
      read_clear_id[s] = vec_read_retire_iid[s];
      read_clear_last[s] = vec_read_retire_last[s];
      read_clear_set[s] = vec_read_clear_set[s];
      read_clear_lo[s] = vec_read_clear_lo[s];
    end
    write_clear_valid[ClearMem] = mem_write_retire;
    write_clear_id[ClearMem] = mem_write_retire_iid;
    write_clear_last[ClearMem] = mem_write_retire_last;
    write_clear_set[ClearMem] = mem_write_clear_set;
    write_clear_lo[ClearMem] = mem_write_clear_lo;
    read_clear_valid[ClearMem] = mem_read_retire;
    read_clear_id[ClearMem] = mem_read_retire_iid;
    read_clear_last[ClearMem] = mem_read_retire_last;
    read_clear_set[ClearMem] = {mem_read_clear_set, 1'b0};
    read_clear_lo[ClearMem] = {mem_read_clear_lo, mem_read_clear_lo};
  end

  // Unpack the spans and queries
  always_comb begin
    alloc_span_valid = {
      alloc_spans.read_b.valid, alloc_spans.read_a.valid, alloc_spans.write.valid
    };
    alloc_span_lo = {alloc_spans.read_b.lo, alloc_spans.read_a.lo, alloc_spans.write.lo};
    alloc_span_hi = {alloc_spans.read_b.hi, alloc_spans.read_a.hi, alloc_spans.write.hi};
    for (int q = 0; q < NumQuery; q++) begin
      query_valid[q] = query[q].valid;
      query_id[q] = query[q].iid;
      for (int r = 0; r < 2; r++) begin
        query_read_valid[q][r] = query[q].read[r].valid;
        query_read_lo[q][r] = query[q].read[r].lo;
        query_read_hi[q][r] = query[q].read[r].hi;
      end
      query_v0[q] = query[q].read_v0;
      query_write_valid[q] = query[q].write.valid;
      query_write_lo[q] = query[q].write.lo;
      query_write_hi[q] = query[q].write.hi;
    end
  end

  spw_scoreboard #(
      .Cfg       (Cfg),
      .NumClear  (NumClear),
      .NumQuery  (NumQuery),
      .QueryReadB(QueryReadB),
      .QueryV0   (QueryV0),
      .QueryWrite(QueryWrite)
  ) u_scoreboard (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc),
      .alloc_id_i         (in_iid),
      .alloc_span_valid_i (alloc_span_valid),
      .alloc_span_lo_i    (alloc_span_lo),
      .alloc_span_hi_i    (alloc_span_hi),
      .alloc_v0_i         (alloc_spans.read_v0),
      .write_clear_valid_i(write_clear_valid),
      .write_clear_id_i   (write_clear_id),
      .write_clear_last_i (write_clear_last),
      .write_clear_set_i  (write_clear_set),
      .write_clear_lo_i   (write_clear_lo),
      .read_clear_valid_i (read_clear_valid),
      .read_clear_id_i    (read_clear_id),
      .read_clear_last_i  (read_clear_last),
      .read_clear_set_i   (read_clear_set),
      .read_clear_lo_i    (read_clear_lo),
      .drop_i             (drop),
      .write_port_i       (write_port),
      .query_valid_i      (query_valid),
      .query_id_i         (query_id),
      .query_read_valid_i (query_read_valid),
      .query_read_lo_i    (query_read_lo),
      .query_read_hi_i    (query_read_hi),
      .query_v0_i         (query_v0),
      .query_write_valid_i(query_write_valid),
      .query_write_lo_i   (query_write_lo),
      .query_write_hi_i   (query_write_hi),
      .query_block_o      (query_block)
  );

  // Pick one finished entry per cycle
  always_comb begin
    complete_pick = |(finished & ~discard_i);
    complete_iid  = '0;
    for (int e = WINDOW_DEPTH - 1; e >= 0; e--) begin
      if (finished[e] && !discard_i[e]) begin
        complete_iid = iid_t'(e);
      end
    end
  end

  // Complete a lane instruction straight from its last write when no other entry waits. Its
  // reads retired no later than that write, so the entry is finished, and the window entry
  // is free one cycle sooner.
  always_comb begin
    complete_fast = 1'b0;
    complete_fast_stream = '0;
    for (int s = NumVec - 1; s >= 0; s--) begin
      fast_finish[s] = vec_write_retire[s] && vec_write_retire_last[s]
          && !discard_i[vec_write_retire_iid[s]];
      if (fast_finish[s]) begin
        complete_fast = !complete_pick;
        complete_fast_stream = ($clog2(NumVec))'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_valid_o <= 1'b0;
      complete_o <= '0;
    end else begin
      complete_valid_o <= complete_pick || complete_fast;
      if (complete_pick) begin
        complete_o.iid <= complete_iid;
        complete_o.fflags <= fflags_q[complete_iid];
        complete_o.vxsat <= vxsat_q[complete_iid];
      end else if (complete_fast) begin
        complete_o.iid <= vec_write_retire_iid[complete_fast_stream];
        complete_o.fflags <= fflags_q[vec_write_retire_iid[complete_fast_stream]]
            | vec_write_fflags[complete_fast_stream];
        complete_o.vxsat <= vxsat_q[vec_write_retire_iid[complete_fast_stream]]
            | vec_write_vxsat[complete_fast_stream];
      end
    end
  end

  // Hold the mask accumulator until its instruction finishes. A grant goes only to the stream
  // working on mask_turn_q, so the owner is loaded from it and the late issue sets only the valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_owner_valid_q <= 1'b0;
      mask_owner_q <= '0;
    end else if (mask_owner_valid_q) begin
      if (finished[mask_owner_q] || (complete_fast
          && (vec_write_retire_iid[complete_fast_stream] == mask_owner_q))) begin
        mask_owner_valid_q <= 1'b0;
      end
    end else begin
      mask_owner_valid_q <= |(vec_mask_grant & vec_issue_valid);
      mask_owner_q <= mask_turn_q;
    end
  end

  // Decode each stream's last micro-op ahead of its issue, which arrives late
  always_comb begin
    vec_issue_fin = '0;
    for (int s = 0; s < NumVec; s++) begin
      vec_last_uop[s] = '0;
      vec_last_uop[s][vec_issue_iid[s]] = vec_issue_last[s];
      vec_issue_fin |= vec_issue_valid[s] ? vec_last_uop[s] : '0;
    end
  end

  // Update the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        state_q[e] <= ENTRY_FREE;
      end
      issue_fin_q <= '0;
      read_issue_fin_q <= '0;
      read_fin_q <= '0;
      write_fin_q <= '0;
      store_done_q <= '0;
      xlane_done_q <= '0;
      reads_out_q <= '0;
      fflags_q <= '0;
      vxsat_q <= '0;
      last_alloc_q <= '1;
    end else begin
      // Progress of the lane streams
      issue_fin_q <= issue_fin_q | vec_issue_fin;
      for (int s = 0; s < NumVec; s++) begin
        if (vec_read_retire[s] && vec_read_retire_last[s]) begin
          read_fin_q[vec_read_retire_iid[s]] <= 1'b1;
        end
        if (vec_write_retire[s]) begin
          fflags_q[vec_write_retire_iid[s]] <= fflags_q[vec_write_retire_iid[s]]
              | vec_write_fflags[s];
          vxsat_q[vec_write_retire_iid[s]] <= vxsat_q[vec_write_retire_iid[s]] | vec_write_vxsat[s];
          if (vec_write_retire_last[s]) begin
            write_fin_q[vec_write_retire_iid[s]] <= 1'b1;
          end
        end
      end

      // Progress of the memory streams
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        reads_out_q[e] <= reads_out_q[e]
            + OutW'(read_count_q && (read_count_iid_q == iid_t'(e)))
            - OutW'(mem_read_retire && (mem_read_retire_iid == iid_t'(e)))
            - OutW'(mem_read_cancel_valid && (mem_read_cancel_iid == iid_t'(e)));
      end
      if (mem_read_issue_valid && mem_read_issue_last) begin
        read_issue_fin_q[mem_read_issue_iid] <= 1'b1;
      end
      if (mem_write_issue_valid && mem_write_issue_last) begin
        issue_fin_q[mem_write_issue_iid] <= 1'b1;
      end
      if (mem_write_retire && mem_write_retire_last) begin
        write_fin_q[mem_write_retire_iid] <= 1'b1;
      end
      if (store_done_live) begin
        store_done_q[store_done_iid_i] <= 1'b1;
        read_issue_fin_q[store_done_iid_i] <= 1'b1;
      end

      // Progress of the cross-lane stream
      if (xlane_send_valid) begin
        issue_fin_q[xlane_send_iid] <= 1'b1;
      end
      if (xlane_finish_valid) begin
        xlane_done_q[xlane_finish_iid] <= 1'b1;
      end
      if (xln_done_valid_i) begin
        fflags_q[xln_done_iid_i] <= fflags_q[xln_done_iid_i] | xln_done_fflags_i;
      end

      // Retire, discard and drain
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        if (discard_i[e] && live[e]) begin
          state_q[e] <= ENTRY_DRAIN;
        end else if (state_q[e] == ENTRY_DRAIN && reads_idle[e]) begin
          state_q[e] <= ENTRY_FREE;
        end
      end
      if (complete_pick) begin
        state_q[complete_iid] <= ENTRY_FREE;
      end else if (complete_fast) begin
        state_q[vec_write_retire_iid[complete_fast_stream]] <= ENTRY_FREE;
      end

      // Open a new entry
      if (alloc) begin
        state_q[in_iid] <= ENTRY_LIVE;
        last_alloc_q <= in_iid;
        issue_fin_q[in_iid] <= in_entry_q.empty || (in_entry_q.insn.unit == UNIT_STORE);
        read_issue_fin_q[in_iid] <= !first_mem_read(
            in_entry_q
        ).valid || in_store_done_q || store_done_early;
        read_fin_q[in_iid] <= 1'b0;
        write_fin_q[in_iid] <= 1'b0;
        store_done_q[in_iid] <= in_store_done_q || store_done_early;
        xlane_done_q[in_iid] <= 1'b0;
        fflags_q[in_iid] <= '0;
        vxsat_q[in_iid] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_q[in_iid] <= in_entry_q;
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < WINDOW_DEPTH; e++) begin : g_entry_check
    complete_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete_pick && complete_iid == iid_t'(e) && !discard_i[e] |=> state_q[e] != ENTRY_LIVE
      || (alloc && in_iid == iid_t'(e)));
    reads_never_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_read_retire && mem_read_retire_iid == iid_t'(e) |-> !reads_idle[e]);
    cancel_never_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_read_cancel_valid && mem_read_cancel_iid == iid_t'(e) |-> !reads_idle[e]);
    reads_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reads_out_q[e] != {OutW{1'b1}});
  end

  for (genvar s = 0; s < NumVec; s++) begin : g_stream_check
    issue_within_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_issue_valid[s] |-> live[vec_issue_iid[s]] && !issue_fin_q[vec_issue_iid[s]]);
    write_within_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_write_retire[s] |-> live[vec_write_retire_iid[s]]
      && !write_fin_q[vec_write_retire_iid[s]]);
  end

  alloc_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> state_q[in_iid] == ENTRY_FREE);
  grant_within_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_write_issue_valid |-> live[mem_write_issue_iid] && !issue_fin_q[mem_write_issue_iid]);
  load_write_within_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_write_retire |-> live[mem_write_retire_iid] && !write_fin_q[mem_write_retire_iid]);
  // The LSU can finish a store while the store still waits in the input stage
  store_done_for_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_done_valid_i |-> store_done_live
    || store_done_early && in_entry_q.insn.unit == UNIT_STORE);
  complete_for_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_pick |-> live[complete_iid]);
  fast_complete_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_fast |-> live[vec_write_retire_iid[complete_fast_stream]]
    && (read_fin_q[vec_write_retire_iid[complete_fast_stream]]
        || (vec_read_retire[complete_fast_stream] && vec_read_retire_last[complete_fast_stream])));
`endif

endmodule

// Lane micro-op stream

module spw_seq_vec_stream
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
  import spw_seq_pkg::*;
#(
    parameter int unsigned Credits   = LANE_QUEUE_DEPTH,
    parameter int unsigned RingDepth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Window
    input iid_mask_t cand_i,
    input iid_t start_i,
    input entry_t [WINDOW_DEPTH-1:0] entry_i,
    input iid_mask_t permit_i,
    input iid_mask_t discard_i,

    // Mask accumulator
    output logic mask_want_o,
    input  logic mask_grant_i,
    input  logic mask_owner_valid_i,
    input  iid_t mask_owner_i,

    // Scoreboard
    output sb_query_t query_o,
    input  logic      block_i,

    // Lanes
    output logic uop_valid_o,
    output uop_t uop_o,
    input logic [NUM_LANES-1:0] read_done_i,
    input logic [NUM_LANES-1:0] write_done_i,
    input fflags_t [NUM_LANES-1:0] fflags_i,
    input logic [NUM_LANES-1:0] vxsat_i,

    // Window updates
    output logic issue_valid_o,
    output iid_t issue_iid_o,
    output logic issue_last_o,
    output logic read_retire_o,
    output iid_t read_retire_iid_o,
    output logic read_retire_last_o,
    output logic [1:0] read_clear_set_o,
    output word_idx_t [1:0] read_clear_lo_o,
    output logic write_retire_o,
    output iid_t write_retire_iid_o,
    output logic write_retire_last_o,
    output logic write_clear_set_o,
    output word_idx_t write_clear_lo_o,
    output fflags_t write_fflags_o,
    output logic write_vxsat_o
);

  localparam int unsigned NumHeads = 3;
  localparam int unsigned RingIdxW = $clog2(RingDepth);
  localparam int unsigned RingPtrW = RingIdxW + 1;
  localparam int unsigned PendW = 4;

  // In-flight micro-op, retired by the lane reports
  typedef struct packed {
    iid_t iid;
    logic last;
    logic rd_vs1;
    word_idx_t vs1_next;
    logic rd_vs2;
    word_idx_t vs2_next;
  } read_record_t;

  typedef struct packed {
    iid_t iid;
    logic last;
    logic word_valid;
    word_idx_t word_after;
  } write_record_t;

  logic gen_valid_q;
  iid_t gen_iid_q;
  entry_t gen_entry_q;
  uop_state_t gen_uop_q;
  logic gen_valid_d;
  iid_t gen_iid_d;
  entry_t gen_entry_d;
  uop_state_t gen_uop_d;
  uop_state_t next_uop;
  uop_state_t first_uop;
  logic next_valid;
  iid_t next_iid;
  entry_t next_entry;

  logic issue;
  logic owned;
  logic mask_ok;
  logic hazard_ok;
  logic credit_ok;
  logic ring_open;
  logic fold_ok;

  read_record_t ring_read_q[RingDepth];
  write_record_t ring_write_q[RingDepth];
  fflags_t ring_fflags_q[RingDepth];
  logic [RingDepth-1:0] ring_vxsat_q;
  logic [RingPtrW-1:0] tail_q;
  logic [RingPtrW-1:0] read_ptr_q;
  logic [RingPtrW-1:0] write_ptr_q;
  logic [RingPtrW-1:0] reads_in_flight;
  logic [RingPtrW-1:0] uops_in_flight;
  read_record_t new_read_record;
  write_record_t new_write_record;
  read_record_t read_record;
  write_record_t write_record;
  logic [RingPtrW-1:0] write_ptr_next;

  logic read_retire;
  logic write_retire;
  logic [NUM_LANES-1:0][PendW-1:0] write_pending;
  logic [NUM_LANES-1:0][RingIdxW-1:0] flag_slot;
  fflags_t slot_fflags[RingDepth];
  logic [RingDepth-1:0] slot_vxsat;

  spw_seq_heads #(
      .NumHeads(NumHeads)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (cand_i),
      .start_i     (start_i),
      .stop_i      (discard_i),
      .busy_valid_i(gen_valid_q),
      .busy_iid_i  (gen_iid_q),
      // Head valid bits are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .head_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .next_valid_o(next_valid),
      .next_iid_o  (next_iid)
  );

  // Read the window entry of the next instruction
  assign next_entry = entry_i[next_iid];

  // Step through the two start micro-ops of a fold before its first fold step
  assign next_uop = lane_uop(
      gen_entry_q,
      gen_uop_q.init && !gen_uop_q.eg[0],
      (gen_uop_q.init && gen_uop_q.eg[0]) ? uop_eg_t'(gen_entry_q.first_eg) : gen_uop_q.eg + 1'b1
  );
  assign first_uop = lane_uop(
      next_entry, next_entry.insn.fold, next_entry.insn.fold ? '0 : uop_eg_t'(next_entry.first_eg)
  );

  // Check hazards, permission, credits and the mask accumulator
  assign owned = mask_owner_valid_i && (mask_owner_i == gen_iid_q);
  assign mask_ok = !gen_entry_q.insn.mask_dst || owned || (!mask_owner_valid_i && mask_grant_i);
  assign mask_want_o = gen_valid_q && gen_entry_q.insn.mask_dst && !owned;

  // Ask for older writers of the sources and older accesses of the destination
  always_comb begin
    query_o.valid = gen_valid_q;
    query_o.iid = gen_iid_q;
    query_o.read[0] = span(gen_uop_q.rd_vs1, gen_uop_q.vs1_word, gen_uop_q.vs1_word);
    query_o.read[1] = span(
      gen_uop_q.rd_vs2,
      gen_uop_q.vs2_word,
      gen_uop_q.vs2_word + word_idx_t'(gen_entry_q.insn.narrow)
    );
    query_o.read_v0 = gen_uop_q.rd_v0;
    query_o.write = span(1'b1, gen_uop_q.vd_word, gen_uop_q.vd_word);
  end

  assign hazard_ok = !block_i;
  assign reads_in_flight = tail_q - read_ptr_q;
  assign uops_in_flight = tail_q - write_ptr_q;
  assign ring_open = (uops_in_flight < RingPtrW'(RingDepth));
  assign credit_ok = (reads_in_flight < RingPtrW'(Credits)) && ring_open;

  // A fold step reads the accumulator word that the micro-op two places before it writes, and the
  // scoreboard does not order one entry against itself. Wait until every micro-op on the port but
  // the last one issued has written, because writes retire in order.
  assign fold_ok = !gen_entry_q.insn.fold || gen_uop_q.init || (uops_in_flight <= RingPtrW'(1));
  assign issue = gen_valid_q && permit_i[gen_iid_q] && !discard_i[gen_iid_q] && hazard_ok
      && credit_ok && mask_ok && fold_ok;

  // Advance the generator
  always_comb begin
    gen_valid_d = gen_valid_q;
    gen_iid_d   = gen_iid_q;
    gen_entry_d = gen_entry_q;
    gen_uop_d   = gen_uop_q;
    if (gen_valid_q && discard_i[gen_iid_q]) begin
      gen_valid_d = 1'b0;
    end else if (issue && !gen_uop_q.last) begin
      gen_uop_d = next_uop;
    end else if ((issue || !gen_valid_q) && next_valid) begin
      gen_valid_d = 1'b1;
      gen_iid_d   = next_iid;
      gen_entry_d = next_entry;
      gen_uop_d   = first_uop;
    end else if (issue) begin
      gen_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
      gen_iid_q   <= '0;
    end else begin
      gen_valid_q <= gen_valid_d;
      gen_iid_q   <= gen_iid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_entry_q <= gen_entry_d;
    gen_uop_q   <= gen_uop_d;
  end

  // Drive the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_valid_o <= 1'b0;
    end else begin
      uop_valid_o <= issue;
    end
  end

  // Load the micro-op whenever one waits, so the late issue drives only the valid bit. The lanes
  // ignore uop_o without uop_valid_o.
  always_ff @(posedge clk_i) begin
    if (gen_valid_q) begin
      uop_o.iid <= gen_iid_q;
      uop_o.op <= gen_entry_q.insn.op;
      uop_o.sew <= gen_entry_q.insn.sew;
      uop_o.wide_dst <= gen_entry_q.insn.wide_dst;
      uop_o.wide_vs2 <= gen_entry_q.insn.wide_vs2;
      uop_o.narrow <= gen_entry_q.insn.narrow;
      uop_o.ext_ratio <= gen_entry_q.insn.ext_ratio;
      uop_o.src_part <= gen_uop_q.src_part;
      uop_o.vd_word <= gen_uop_q.vd_word;
      uop_o.vs1_word <= gen_uop_q.vs1_word;
      uop_o.vs2_word <= gen_uop_q.vs2_word;
      uop_o.rd_vs1 <= gen_uop_q.rd_vs1;
      uop_o.rd_vs2 <= gen_uop_q.rd_vs2;
      uop_o.rd_vd <= gen_uop_q.rd_vd;
      uop_o.scalar_op <= gen_entry_q.insn.scalar_op;
      uop_o.scalar <= gen_entry_q.insn.scalar;
      uop_o.masked <= !gen_entry_q.insn.vm;
      uop_o.eg <= gen_uop_q.eg;
      uop_o.vstart <= gen_entry_q.insn.vstart;
      uop_o.vl <= gen_entry_q.insn.vl;
      uop_o.frm <= gen_entry_q.insn.frm;
      uop_o.vxrm <= gen_entry_q.insn.vxrm;
      uop_o.mask_dst <= gen_entry_q.insn.mask_dst;
      uop_o.mask_first <= gen_uop_q.mask_first;
      uop_o.mask_last <= gen_uop_q.mask_last;

      // Write the identity over the whole accumulator word with an unmasked scalar move
      if (gen_uop_q.init) begin
        uop_o.op <= (gen_entry_q.insn.unit == UNIT_FPU) ? uop_code_t'(FPU_MV) : uop_code_t'(INT_MV);
        uop_o.sew <= gen_entry_q.insn.vd.eew;
        uop_o.wide_dst <= 1'b0;
        uop_o.wide_vs2 <= 1'b0;
        uop_o.scalar_op <= 1'b1;
        uop_o.masked <= 1'b0;
        uop_o.vstart <= '0;
        uop_o.vl <= vl_t'(WORDS_PER_REG * EG_BYTES) >> gen_entry_q.insn.vd.eew;
      end
    end
  end

  assign issue_valid_o = issue;
  assign issue_iid_o   = gen_iid_q;
  assign issue_last_o  = gen_uop_q.last;

  // Record what each retirement clears
  always_comb begin
    new_read_record.iid = gen_iid_q;
    new_read_record.last = gen_uop_q.last;
    new_read_record.rd_vs1 = gen_uop_q.rd_vs1;
    new_read_record.rd_vs2 = gen_uop_q.rd_vs2;

    // Keep only the source group of a fold, whose accumulator words stay pending as writes
    if (gen_entry_q.insn.fold) begin
      new_read_record.rd_vs1 = gen_entry_q.insn.wide_dst;
      new_read_record.rd_vs2 = !gen_entry_q.insn.wide_dst;
    end
    new_read_record.vs1_next = next_uop.vs1_word;
    new_read_record.vs2_next = next_uop.vs2_word;
    new_write_record.iid = gen_iid_q;
    new_write_record.last = gen_uop_q.last;
    new_write_record.word_valid = !gen_entry_q.insn.mask_dst && !gen_entry_q.insn.fold;
    new_write_record.word_after = gen_uop_q.vd_word + 1'b1;
  end

  // Count lane reports
  spw_seq_report_count #(
      .Lanes (NUM_LANES),
      .CountW(PendW)
  ) u_read_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pulse_i  (read_done_i),
      .retire_o (read_retire),
      // Per-lane counts are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .pending_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  spw_seq_report_count #(
      .Lanes (NUM_LANES),
      .CountW(PendW)
  ) u_write_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pulse_i  (write_done_i),
      .retire_o (write_retire),
      .pending_o(write_pending)
  );

  // Keep the in-flight ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
    end else begin
      if (issue) begin
        tail_q <= tail_q + 1'b1;
      end
      if (read_retire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (write_retire) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  // Write the free tail slot ahead of the issue, which claims it by moving the tail
  always_ff @(posedge clk_i) begin
    if (gen_valid_q && ring_open) begin
      ring_read_q[tail_q[RingIdxW-1:0]]  <= new_read_record;
      ring_write_q[tail_q[RingIdxW-1:0]] <= new_write_record;
    end
  end

  // Collect flags per micro-op as each lane writes it
  always_comb begin
    for (int r = 0; r < RingDepth; r++) begin
      slot_fflags[r] = '0;
      slot_vxsat[r]  = 1'b0;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      flag_slot[l] = write_ptr_q[RingIdxW-1:0] + RingIdxW'(write_pending[l]);
      if (write_done_i[l]) begin
        slot_fflags[flag_slot[l]] = slot_fflags[flag_slot[l]] | fflags_i[l];
        slot_vxsat[flag_slot[l]]  = slot_vxsat[flag_slot[l]] | vxsat_i[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RingDepth; r++) begin
        ring_fflags_q[r] <= '0;
      end
      ring_vxsat_q <= '0;
    end else begin
      for (int r = 0; r < RingDepth; r++) begin
        if (ring_open && (tail_q[RingIdxW-1:0] == RingIdxW'(r))) begin
          ring_fflags_q[r] <= '0;
          ring_vxsat_q[r]  <= 1'b0;
        end else begin
          ring_fflags_q[r] <= ring_fflags_q[r] | slot_fflags[r];
          ring_vxsat_q[r]  <= ring_vxsat_q[r] | slot_vxsat[r];
        end
      end
    end
  end

  assign read_record = ring_read_q[read_ptr_q[RingIdxW-1:0]];

  // Keep the oldest write record in a register of its own, a copy of its ring slot, because the
  // scoreboard applies a write clear to the queries of the same cycle and the ring's read
  // multiplexer would lengthen the issue path. A slot written in this cycle is forwarded.
  assign write_ptr_next = write_ptr_q + RingPtrW'(write_retire);

  always_ff @(posedge clk_i) begin
    if (gen_valid_q && ring_open && (tail_q == write_ptr_next)) begin
      write_record <= new_write_record;
    end else begin
      write_record <= ring_write_q[write_ptr_next[RingIdxW-1:0]];
    end
  end

  // Report retirements. A read retirement moves each source span up to the next micro-op's
  // word, and a write retirement moves the destination span past the word written.
  assign read_clear_set_o[0] = read_record.rd_vs1;
  assign read_clear_lo_o[0]  = read_record.vs1_next;
  assign read_clear_set_o[1] = read_record.rd_vs2;
  assign read_clear_lo_o[1]  = read_record.vs2_next;
  assign write_clear_set_o   = write_record.word_valid;
  assign write_clear_lo_o    = write_record.word_after;

  always_comb begin
    write_fflags_o = ring_fflags_q[write_ptr_q[RingIdxW-1:0]];
    write_vxsat_o  = ring_vxsat_q[write_ptr_q[RingIdxW-1:0]];
    for (int l = 0; l < NUM_LANES; l++) begin
      if (write_done_i[l] && (write_pending[l] == '0)) begin
        write_fflags_o = write_fflags_o | fflags_i[l];
        write_vxsat_o  = write_vxsat_o | vxsat_i[l];
      end
    end
  end

  assign read_retire_o = read_retire;
  assign read_retire_iid_o = read_record.iid;
  assign read_retire_last_o = read_record.last;
  assign write_retire_o = write_retire;
  assign write_retire_iid_o = write_record.iid;
  assign write_retire_last_o = write_record.last;

`ifndef SYNTHESIS
  issue_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> reads_in_flight < RingPtrW'(Credits));
  write_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> permit_i[gen_iid_q]);
  read_retire_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_retire |-> read_ptr_q != tail_q);
  write_record_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uops_in_flight != '0 |-> write_record == ring_write_q[write_ptr_q[RingIdxW-1:0]]);
  write_retire_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_retire |-> (write_ptr_q != read_ptr_q) || read_retire);
  mask_single_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && gen_entry_q.insn.mask_dst |-> owned || !mask_owner_valid_i);
`endif

endmodule

// Load and store streams

module spw_seq_mem_stream
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_seq_pkg::*;
#(
    parameter int unsigned ReadDepth  = 16,
    parameter int unsigned GrantDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Window
    input iid_mask_t load_read_cand_i,
    input iid_mask_t store_read_cand_i,
    input iid_mask_t load_write_cand_i,
    input logic alloc_valid_i,
    input iid_t alloc_iid_i,
    input entry_t [WINDOW_DEPTH-1:0] entry_i,
    input iid_mask_t permit_i,
    input iid_mask_t discard_i,
    input iid_mask_t store_stop_i,
    input iid_mask_t load_reads_done_i,

    // Scoreboard: load reads, store reads, load writes
    output sb_query_t [2:0] query_o,
    input logic [2:0] block_i,

    // Load-store unit
    input ldw_count_t [WINDOW_DEPTH-1:0] ldw_count_i,
    output logic ldw_valid_o,
    input logic ldw_ready_i,
    output ldw_grant_t ldw_o,
    output logic lsu_rd_valid_o,
    input logic lsu_rd_ready_i,
    output lsu_rd_req_t lsu_rd_o,

    // Lanes
    input logic [NUM_LANES-1:0] read_done_i,
    input logic [NUM_LANES-1:0] write_done_i,

    // Window updates
    output logic read_issue_valid_o,
    output iid_t read_issue_iid_o,
    output logic read_issue_last_o,
    output logic read_cancel_valid_o,
    output iid_t read_cancel_iid_o,
    output logic write_issue_valid_o,
    output iid_t write_issue_iid_o,
    output logic write_issue_last_o,
    output logic read_retire_o,
    output iid_t read_retire_iid_o,
    output logic read_retire_last_o,
    output logic read_clear_set_o,
    output word_idx_t read_clear_lo_o,
    output logic write_retire_o,
    output iid_t write_retire_iid_o,
    output logic write_retire_last_o,
    output logic write_clear_set_o,
    output word_idx_t write_clear_lo_o
);

  localparam int unsigned NumHeads = 2;
  localparam int unsigned PendW = 4;

  iid_t start_q;

  typedef struct packed {
    iid_t iid;
    logic last;
    logic clear;
    word_idx_t word;
  } record_t;

  // Register reads of loads and stores
  logic load_req_valid;
  lsu_rd_req_t load_req;
  logic load_req_last;
  logic load_take;
  logic store_req_valid;
  lsu_rd_req_t store_req;
  logic store_req_last;
  logic store_take;
  logic store_req_first_field;
  logic load_older;
  logic store_behind_load;
  logic load_behind_store;
  logic read_slot_free;
  localparam int unsigned ReadCountW = $clog2(ReadDepth + 1);

  logic read_fifo_full;
  logic [ReadCountW-1:0] read_fifo_count;
  logic read_accept;
  logic read_cancel;
  record_t held_record_q;
  logic read_fifo_empty;
  record_t read_record_in;
  record_t read_record;
  logic read_retire;

  // Copy the window's oldest position from the allocations. The age compares of the read arbiter
  // reach the window update ports, so they must start at a flop of this block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (alloc_valid_i) begin
      start_q <= alloc_iid_i + 1'b1;
    end
  end

  spw_seq_mem_read u_load_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cand_i           (load_read_cand_i),
      .start_i          (start_q),
      .entry_i          (entry_i),
      .stop_i           (discard_i),
      .query_o          (query_o[0]),
      .block_i          (block_i[0]),
      .req_valid_o      (load_req_valid),
      .req_o            (load_req),
      .req_last_o       (load_req_last),
      // Load reads clear nothing before their last
      // verilator lint_off PINCONNECTEMPTY
      .req_first_field_o(),
      // verilator lint_on PINCONNECTEMPTY
      .req_take_i       (load_take)
  );

  spw_seq_mem_read u_store_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cand_i           (store_read_cand_i),
      .start_i          (start_q),
      .entry_i          (entry_i),
      .stop_i           (discard_i | store_stop_i),
      .query_o          (query_o[1]),
      .block_i          (block_i[1]),
      .req_valid_o      (store_req_valid),
      .req_o            (store_req),
      .req_last_o       (store_req_last),
      .req_first_field_o(store_req_first_field),
      .req_take_i       (store_take)
  );

  // Find a candidate older than the given instruction
  function automatic logic older_candidate(input iid_mask_t cand, input iid_t iid,
                                           input iid_t start);
    logic found;
    found = 1'b0;
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      if (cand[e] && ((iid_t'(e) - start) < (iid - start))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Hold store reads while an older load still has reads to send. The LSU may keep store data
  // waiting for an older load's indices, and a store read in the port would then block them.
  assign store_behind_load = older_candidate(load_read_cand_i, store_req.iid, start_q);

  // Hold a load's index reads while an older store still has reads to send. A refused index
  // read stays in the port, and the LSU gives index buffer room in program order.
  assign load_behind_store = older_candidate(store_read_cand_i, load_req.iid, start_q);

  // Give the read port to the older request, keeping a FIFO place for the one in the port
  assign load_older = (load_req.iid - start_q) < (store_req.iid - start_q);
  assign read_accept = lsu_rd_valid_o && lsu_rd_ready_i;
  assign read_slot_free = (!lsu_rd_valid_o || lsu_rd_ready_i) && !read_fifo_full
      && (read_fifo_count < ReadCountW'(ReadDepth - 1));
  assign load_take = read_slot_free && load_req_valid && (!store_req_valid || load_older)
      && !(load_behind_store && (load_req.kind == LSU_RD_INDEX));
  assign store_take = read_slot_free && store_req_valid && !store_behind_load && !load_take;

  // Withdraw a waiting request of a discarded instruction. Its iid may soon name a new
  // instruction in the LSU.
  assign read_cancel = lsu_rd_valid_o && !lsu_rd_ready_i && discard_i[lsu_rd_o.iid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_rd_valid_o <= 1'b0;
    end else if (load_take || store_take) begin
      lsu_rd_valid_o <= 1'b1;
    end else if (lsu_rd_ready_i || read_cancel) begin
      lsu_rd_valid_o <= 1'b0;
    end
  end

  // Only store data reads clear words one by one. In a segment store only the first field moves
  // the data span, because the later fields lie above the first field's next word.
  always_comb begin
    read_record_in.iid   = load_take ? load_req.iid : store_req.iid;
    read_record_in.last  = load_take ? load_req_last : store_req_last;
    read_record_in.clear = store_take && (store_req.kind == LSU_RD_DATA) && store_req_first_field;
    read_record_in.word  = store_req.word;
  end

  always_ff @(posedge clk_i) begin
    if (load_take) begin
      lsu_rd_o <= load_req;
    end else if (store_take) begin
      lsu_rd_o <= store_req;
    end
    if (load_take || store_take) begin
      held_record_q <= read_record_in;
    end
  end

  spw_fifo #(
      .data_t(record_t),
      .Depth (ReadDepth)
  ) u_read_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (read_accept),
      .data_i (held_record_q),
      .full_o (read_fifo_full),
      .pop_i  (read_retire),
      .data_o (read_record),
      .empty_o(read_fifo_empty),
      .count_o(read_fifo_count)
  );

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

  assign read_issue_valid_o = load_take || store_take;
  assign read_issue_iid_o = read_record_in.iid;
  assign read_issue_last_o = read_record_in.last;
  assign read_cancel_valid_o = read_cancel;
  assign read_cancel_iid_o = lsu_rd_o.iid;
  assign read_retire_o = read_retire;
  assign read_retire_iid_o = read_record.iid;

  assign read_retire_last_o = read_record.last;
  assign read_clear_set_o = read_record.clear;
  assign read_clear_lo_o = read_record.word + 1'b1;

  // Load write grants
  logic next_valid;
  iid_t next_iid;
  entry_t next_entry;

  logic grant_valid_q;
  iid_t grant_iid_q;
  entry_t grant_entry_q;
  eg_idx_t grant_eg_q;
  field_t grant_field_q;
  ldw_count_t grant_count_q;
  logic grant_valid_d;
  iid_t grant_iid_d;
  entry_t grant_entry_d;
  eg_idx_t grant_eg_d;
  field_t grant_field_d;
  logic grant_field_last;
  eg_idx_t grant_seg_eg;
  word_idx_t grant_word;
  logic grant_last;
  logic grant_issue;
  logic grant_fifo_full;
  logic grant_fifo_empty;
  record_t grant_record_in;
  record_t grant_record;
  logic write_retire;

  spw_seq_heads #(
      .NumHeads(NumHeads)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_i      (load_write_cand_i),
      .start_i     (start_q),
      .stop_i      (discard_i),
      .busy_valid_i(grant_valid_q),
      .busy_iid_i  (grant_iid_q),
      // Head valid bits are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .head_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .next_valid_o(next_valid),
      .next_iid_o  (next_iid)
  );

  // Read the window entry of the next instruction
  assign next_entry = entry_i[next_iid];

  // Grant every field of one EG before the next EG
  assign grant_seg_eg = segment_eg(grant_entry_q.insn, grant_field_q, grant_eg_q);
  assign grant_word = base_word(grant_entry_q.insn.vd.base) + word_idx_t'(grant_seg_eg);
  assign grant_field_last = (grant_field_q == grant_entry_q.insn.nf);
  assign grant_last = grant_field_last && (grant_eg_q == grant_entry_q.last_eg);

  always_comb begin
    query_o[2] = '0;
    query_o[2].valid = grant_valid_q;
    query_o[2].iid = grant_iid_q;
    query_o[2].write = span(1'b1, grant_word, grant_word);
  end

  // Grant once older readers and writers of the word are done and the LSU holds the data. A
  // load also waits for its own mask and index reads, because its destination may overlap its
  // index register.
  assign grant_issue = grant_valid_q && permit_i[grant_iid_q] && !discard_i[grant_iid_q]
      && load_reads_done_i[grant_iid_q] && (grant_count_q < ldw_count_i[grant_iid_q])
      && !block_i[2]
      && (!ldw_valid_o || ldw_ready_i) && !grant_fifo_full;

  always_comb begin
    grant_valid_d = grant_valid_q;
    grant_iid_d = grant_iid_q;
    grant_entry_d = grant_entry_q;
    grant_eg_d = grant_eg_q;
    grant_field_d = grant_field_q;
    if (grant_valid_q && discard_i[grant_iid_q]) begin
      grant_valid_d = 1'b0;
    end else if (grant_issue && !grant_field_last) begin
      grant_field_d = grant_field_q + 1'b1;
    end else if (grant_issue && !grant_last) begin
      grant_eg_d = grant_eg_q + 1'b1;
      grant_field_d = '0;
    end else if ((grant_issue || !grant_valid_q) && next_valid) begin
      grant_valid_d = 1'b1;
      grant_iid_d = next_iid;
      grant_entry_d = next_entry;
      grant_eg_d = next_entry.first_eg;
      grant_field_d = '0;
    end else if (grant_issue) begin
      grant_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_iid_q   <= '0;
      grant_count_q <= '0;
      ldw_valid_o   <= 1'b0;
    end else begin
      grant_valid_q <= grant_valid_d;
      grant_iid_q   <= grant_iid_d;
      if (grant_issue && !grant_last) begin
        grant_count_q <= grant_count_q + 1'b1;
      end else if (grant_issue || !grant_valid_q) begin
        grant_count_q <= '0;
      end
      if (grant_issue) begin
        ldw_valid_o <= 1'b1;
      end else if (ldw_ready_i) begin
        ldw_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    grant_entry_q <= grant_entry_d;
    grant_eg_q <= grant_eg_d;
    grant_field_q <= grant_field_d;
    if (grant_issue) begin
      ldw_o.iid  <= grant_iid_q;
      ldw_o.eg   <= grant_seg_eg;
      ldw_o.word <= grant_word;
    end
  end

  assign grant_record_in.iid   = grant_iid_q;
  assign grant_record_in.last  = grant_last;
  assign grant_record_in.clear = (grant_field_q == '0);
  assign grant_record_in.word  = grant_word;

  spw_fifo #(
      .data_t(record_t),
      .Depth (GrantDepth)
  ) u_grant_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (grant_issue),
      .data_i (grant_record_in),
      .full_o (grant_fifo_full),
      .pop_i  (write_retire),
      .data_o (grant_record),
      .empty_o(grant_fifo_empty),
      // The FIFO fill level is not needed here
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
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
      // Per-lane counts are not needed here
      // verilator lint_off PINCONNECTEMPTY
      .pending_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign write_issue_valid_o = grant_issue;
  assign write_issue_iid_o = grant_iid_q;
  assign write_issue_last_o = grant_last;
  assign write_retire_o = write_retire;
  assign write_retire_iid_o = grant_record.iid;
  assign write_retire_last_o = grant_record.last;
  assign write_clear_set_o = grant_record.clear;
  assign write_clear_lo_o = grant_record.word + 1'b1;

`ifndef SYNTHESIS
  grant_with_permission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_issue |-> permit_i[grant_iid_q]);
  read_retire_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_retire |-> !read_fifo_empty);
  write_retire_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_retire |-> !grant_fifo_empty);
  lsu_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_rd_valid_o && !lsu_rd_ready_i && !read_cancel |=> lsu_rd_valid_o && $stable(
      lsu_rd_o
  ));
  ldw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ldw_valid_o && !ldw_ready_i |=> ldw_valid_o && $stable(
      ldw_o
  ));
`endif

endmodule

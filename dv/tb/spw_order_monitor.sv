// Memory-order invariant monitor

module spw_order_monitor
  import spw_pkg::*;
  import spw_if_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic issue_valid_i,
    input logic issue_ready_i,
    input issue_t issue_i,
    input logic report_valid_i,
    input logic report_ready_i,
    input report_t report_i,
    input logic flush_i,
    input axi_req_t axi_req_i,
    input axi_resp_t axi_resp_i
);

  // Fails in the cycle a lane writes a register-file word, or the block sends an AW request or a W
  // beat, for an instruction that is younger in program order than a memory instruction whose
  // report has not yet been taken at the report port. A memory instruction is any instruction with
  // the LOAD-FP or STORE-FP major opcode and a vector width, so one that turns out illegal is held
  // to the same rule until its illegal report. Program order is the order of the core model's issue
  // handshakes. The monitor also fails on a write by an instruction discarded behind a trap, and it
  // collects the FP flags of every instruction for the per-instruction flag check.
  //
  // Each report must carry the tag of the oldest accepted instruction of the current stream that
  // has no report yet. A trap report drops every younger one, and an instruction accepted between
  // a trap report and its flush must never be reported.
  //
  // What it reads inside the block:
  //   report queue allocation   iid, core tag and whether the entry is internal
  //   lane inputs               iid of every micro-op and raw write, per port
  //   lane writeback            done per source and the word it takes
  //   lane register file        bank write enables, rows and byte enables
  //   store path                the queue entry of every write it starts (AW and W order)
  //   sequencer completions     iid and FP flags
  // Internal entries (reshuffles, scratch copies and reduction folds) take their place just after
  // the last reported instruction allocated before them, so a reshuffle inserted for a load is
  // older than that load and a fold is younger than every instruction before its reduction.
  //
  // What it cannot see:
  //   a write with every byte enable low, which changes nothing
  //   a mask-accumulator update before the last micro-op of a mask word, not a register write
  //   AXI reads, which need no permission
  //   instructions issued in a flush cycle or between a trap report and its flush
  //   the interface's stronger rule that waits for every older report, not only memory ones

  // Writeback sources of a lane: the three unit ports, then the LSU and cross-lane raw writes
  localparam int unsigned NumSources = 5;
  localparam int unsigned SourceLsu = 3;
  localparam int unsigned SourceXln = 4;
  localparam int unsigned MaxPrinted = 20;

  typedef struct {
    bit live;
    bit internal;
    bit discarded;
    longint key;
    longint unsigned owner;
    bit owner_known;
    bit early_done;
    logic [4:0] early_flags;
  } slot_t;

  typedef struct {
    longint unsigned seq;
    tag_t tag;
    logic [31:0] insn;
  } pending_t;

  typedef struct {
    longint unsigned seq;
    tag_t tag;
    logic [31:0] insn;
    longint unsigned cycle;
  } awaited_t;

  typedef struct {
    bit allocated;
    bit own_done;
    int unsigned open_parts;
    logic [4:0] flags;
  } dut_flags_t;

  typedef struct {
    bit compare;
    logic [4:0] flags;
    string where;
  } expect_t;

  typedef struct {
    iid_t iid;
    word_idx_t word;
    bit absorbed;
  } done_t;

  // Program order
  longint unsigned issue_seq = 0;
  longint unsigned epoch_start = 1;
  longint unsigned last_alloc_seq = 0;
  longint unsigned tag_seq[256];
  bit tag_known[256];
  bit tag_dropped[256];
  slot_t slots[WINDOW_DEPTH];
  iid_t orphans[$];
  pending_t unreported[$];
  awaited_t awaited[$];
  bit dropping = 1'b0;

  // Writers in flight
  iid_t lane_queue[NUM_LANES][NumSources][$];
  done_t granted_last[NUM_LANES][$];
  iid_t aw_queue[$];
  iid_t w_queue[$];
  bit aw_seen = 1'b0;
  bit w_seen = 1'b0;

  // Flags per instruction, by issue number
  dut_flags_t dut_flags[longint unsigned];
  expect_t expected[longint unsigned];

  // Statistics and failures
  longint unsigned cycle = 0;
  longint unsigned rf_writes = 0;
  longint unsigned aw_count = 0;
  longint unsigned w_count = 0;
  longint unsigned writes_in_window = 0;
  longint unsigned flags_compared = 0;
  longint unsigned flag_errors = 0;
  longint unsigned tags_reported = 0;
  int unsigned printed = 0;

  // Taps inside the block
  logic alloc_fire;
  iid_t alloc_iid;
  logic alloc_internal;
  tag_t alloc_tag;
  logic internal_reset;
  logic complete_valid;
  complete_t complete;
  iid_mask_t discard;
  logic [2:0] uop_valid;
  iid_t [2:0] uop_iid;
  logic lsu_wr_valid;
  logic xln_wr_valid;
  iid_t [NUM_LANES-1:0] lsu_wr_iid;
  iid_t [NUM_LANES-1:0] xln_wr_iid;
  logic store_fire;
  iid_t store_fire_iid;

  assign internal_reset = !tb_top.u_vpu.rst_sync_n;
  assign alloc_fire = tb_top.u_vpu.u_dispatch.u_report_queue.alloc_valid_i
      && tb_top.u_vpu.u_dispatch.u_report_queue.alloc_ready_o;
  assign alloc_iid = tb_top.u_vpu.u_dispatch.u_report_queue.alloc_iid_o;
  assign alloc_internal = tb_top.u_vpu.u_dispatch.u_report_queue.alloc_i.internal;
  assign alloc_tag = tb_top.u_vpu.u_dispatch.u_report_queue.alloc_i.tag;
  assign complete_valid = tb_top.u_vpu.complete_valid;
  assign complete = tb_top.u_vpu.complete;
  assign discard = tb_top.u_vpu.discard;
  assign uop_valid = {tb_top.u_vpu.int_uop_valid, tb_top.u_vpu.fpu_uop_valid,
                      tb_top.u_vpu.fma_uop_valid};
  assign uop_iid = {tb_top.u_vpu.int_uop.iid, tb_top.u_vpu.fpu_uop.iid, tb_top.u_vpu.fma_uop.iid};
  assign lsu_wr_valid = tb_top.u_vpu.lane_lsu_wr_valid;
  assign xln_wr_valid = tb_top.u_vpu.lane_xln_wr_valid;
  assign store_fire = tb_top.u_vpu.u_lsu.u_store.any_fire;
  assign store_fire_iid =
      tb_top.u_vpu.u_lsu.u_store.ent_i[tb_top.u_vpu.u_lsu.u_store.fire_qidx].iid;

  logic [NUM_LANES-1:0][NumSources-1:0] wb_done;
  word_idx_t [NUM_LANES-1:0][NumSources-1:0] wb_word;
  logic [NUM_LANES-1:0][NumSources-1:0] wb_absorbed;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] bank_write;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_IDX_W-1:0] bank_row;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lsu_wr_iid[lane] = tb_top.u_vpu.lane_lsu_wr[lane].iid;
    assign xln_wr_iid[lane] = tb_top.u_vpu.lane_xln_wr[lane].iid;
    for (genvar source = 0; source < NumSources; source++) begin : g_source
      assign wb_done[lane][source] = tb_top.u_vpu.g_lane[lane].u_lane.wb_done[source];
      assign wb_word[lane][source] = tb_top.u_vpu.g_lane[lane].u_lane.wb_entry[source].word;
      assign wb_absorbed[lane][source] = tb_top.u_vpu.g_lane[lane].u_lane.wb_entry[source].mask_dst
          && !tb_top.u_vpu.g_lane[lane].u_lane.wb_entry[source].mask_last;
    end
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign bank_write[lane][bank] = tb_top.u_vpu.g_lane[lane].u_lane.u_vrf.wr_en_i[bank]
          && tb_top.u_vpu.g_lane[lane].u_lane.u_vrf.wr_be_i[bank] != '0;
      assign bank_row[lane][bank] = tb_top.u_vpu.g_lane[lane].u_lane.u_vrf.wr_row_i[bank];
    end
  end

  // Stop the run on a broken rule or on a view the monitor cannot keep
  function automatic void fail(string message);
    $error("order monitor [%0d]: %s", cycle, message);
  endfunction

  function automatic string describe(iid_t iid);
    if (!slots[iid].live) return $sformatf("iid %0d (not allocated)", iid);
    if (slots[iid].internal) return $sformatf("internal iid %0d after issue %0d", iid,
                                                slots[iid].key / 2);
    return $sformatf("iid %0d, issue %0d", iid, slots[iid].key / 2);
  endfunction

  // Check one write against every older unreported memory instruction
  function automatic void check_write(iid_t iid, string what);
    if (!slots[iid].live) begin
      fail($sformatf("%s by iid %0d, which holds no instruction", what, iid));
      return;
    end
    if (slots[iid].discarded) begin
      fail($sformatf("%s by %s, which was discarded behind a trap", what, describe(iid)));
      return;
    end
    if (unreported.size() > 0) begin
      writes_in_window++;
      if (2 * longint'(unreported[0].seq) < slots[iid].key) begin
        fail($sformatf(
             "%s by %s before the report of older memory instruction tag %0d (issue %0d, %08h)",
             what,
             describe(iid),
             unreported[0].tag,
             unreported[0].seq,
             unreported[0].insn
             ));
      end
    end
  endfunction

  // Every accepted instruction of the current stream is reported once, in program order
  function automatic void check_report_tag(tag_t tag, bit trap);
    int position;
    if (awaited.size() == 0) begin
      fail($sformatf("report of tag %0d, but no accepted instruction awaits a report", tag));
      return;
    end
    position = -1;
    foreach (awaited[i]) begin
      if (position < 0 && awaited[i].tag == tag) position = i;
    end
    if (position < 0) begin
      fail($sformatf(
           "report of tag %0d, which was never accepted, was discarded or was already reported (tag %0d, issue %0d, is next)",
           tag,
           awaited[0].tag,
           awaited[0].seq
           ));
      return;
    end
    if (position > 0) begin
      fail($sformatf(
           "report of tag %0d (issue %0d) before that of tag %0d (issue %0d, %08h, accepted in cycle %0d)",
           tag,
           awaited[position].seq,
           awaited[0].tag,
           awaited[0].seq,
           awaited[0].insn,
           awaited[0].cycle
           ));
    end
    tags_reported++;
    awaited.delete(position);

    // Discard every younger instruction behind a trap
    if (trap) awaited.delete();
  endfunction

  // Accepted instructions still waiting for their report, for the end of a test
  function automatic int unsigned awaiting_reports();
    return awaited.size();
  endfunction

  function automatic void print_awaiting(int unsigned limit);
    foreach (awaited[i]) begin
      if (i >= limit) break;
      $display("  never reported: tag %0d, issue %0d, %08h, accepted in cycle %0d", awaited[i].tag,
               awaited[i].seq, awaited[i].insn, awaited[i].cycle);
    end
  endfunction

  function automatic bit is_memory(logic [31:0] insn);
    logic [2:0] width;
    width = insn[14:12];
    return (insn[6:0] == 7'b0000111 || insn[6:0] == 7'b0100111)
        && (width == 3'b000 || width == 3'b101 || width == 3'b110 || width == 3'b111);
  endfunction

  // Register-file word at a bank row
  function automatic word_idx_t bank_word(int unsigned bank, int unsigned row);
    for (int unsigned offset = 0; offset < 4; offset++) begin
      word_idx_t word;
      word = word_idx_t'(row * 4 + offset);
      if (int'(word_bank(word)) == bank) return word;
    end
    return '0;
  endfunction

  // Compare the flags of one instruction once both sides are known
  function automatic void try_compare(longint unsigned seq);
    if (!dut_flags.exists(seq) || !expected.exists(seq)) return;
    if (!dut_flags[seq].own_done || dut_flags[seq].open_parts != 0) return;
    if (expected[seq].compare) begin
      flags_compared++;
      if (dut_flags[seq].flags != expected[seq].flags) begin
        flag_errors++;
        if (printed < MaxPrinted) begin
          printed++;
          $display("  MISMATCH [%0d] %s: fflags %05b, expected %05b", cycle, expected[seq].where,
                   dut_flags[seq].flags, expected[seq].flags);
        end
      end
    end
    dut_flags.delete(seq);
    expected.delete(seq);
  endfunction

  // Expected flags of one reported instruction, from the checker
  function automatic void expect_flags(tag_t tag, logic [4:0] flags, bit compare, string where);
    longint unsigned seq;
    if (!tag_known[tag]) return;
    seq = tag_seq[tag];
    if (seq < epoch_start) return;
    expected[seq] = '{compare: compare, flags: flags, where: where};
    try_compare(seq);
  endfunction

  // Expected flags that no completion has met, counted only where they are nonzero
  function automatic int unsigned unmatched_flags();
    int unsigned count;
    count = 0;
    foreach (expected[seq]) if (expected[seq].compare && expected[seq].flags != '0) count++;
    return count;
  endfunction

  // Name the first few of them, with what the completion side has seen
  function automatic void print_unmatched(int unsigned limit);
    int unsigned count;
    count = 0;
    foreach (expected[seq]) begin
      if (!expected[seq].compare || expected[seq].flags == '0 || count >= limit) continue;
      count++;
      if (dut_flags.exists(seq)) begin
        $display("  unmatched flags: issue %0d %s, expected %05b, completion %0d, %0d parts open",
                 seq, expected[seq].where, expected[seq].flags, dut_flags[seq].own_done,
                 dut_flags[seq].open_parts);
      end else begin
        $display("  unmatched flags: issue %0d %s, expected %05b, never allocated", seq,
                 expected[seq].where, expected[seq].flags);
      end
    end
  endfunction

  function automatic void add_flags(longint unsigned seq, logic [4:0] flags, bit own);
    if (!dut_flags.exists(seq)) dut_flags[seq] = '{allocated: 1'b0, own_done: 1'b0, open_parts: 0,
                                                   flags: '0};
    dut_flags[seq].flags |= flags;
    if (own) dut_flags[seq].own_done = 1'b1;
    else dut_flags[seq].open_parts--;
    try_compare(seq);
  endfunction

  function automatic void clear_state();
    foreach (slots[i]) slots[i] = '{default: '0};
    foreach (tag_known[i]) tag_known[i] = 1'b0;
    orphans.delete();
    unreported.delete();
    awaited.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int source = 0; source < NumSources; source++) lane_queue[lane][source].delete();
      granted_last[lane].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    dut_flags.delete();
    expected.delete();
    aw_seen = 1'b0;
    w_seen = 1'b0;
    dropping = 1'b0;
    last_alloc_seq = issue_seq;
    epoch_start = issue_seq + 1;
  endfunction

  function automatic string summary();
    return $sformatf(
        "order monitor: %0d register writes, %0d AW, %0d W beats checked, %0d of them behind an unreported memory instruction, %0d flag sets compared",
        rf_writes,
        aw_count,
        w_count,
        writes_in_window,
        flags_compared
    );
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni || internal_reset) begin
      clear_state();
    end else begin
      bit was_dropping;

      // End the drop window on a flush in a later cycle than the trap report
      was_dropping = dropping;
      if (flush_i) dropping = 1'b0;

      // Number issued instructions in program order
      if (issue_valid_i && issue_ready_i) begin
        tag_t tag;
        issue_seq++;
        tag = issue_i.tag;
        tag_seq[tag] = issue_seq;
        tag_known[tag] = 1'b1;
        tag_dropped[tag] = was_dropping;
        if (!was_dropping && is_memory(issue_i.insn)) begin
          unreported.push_back('{seq: issue_seq, tag: tag, insn: issue_i.insn});
        end
        if (!was_dropping) begin
          awaited.push_back('{seq: issue_seq, tag: tag, insn: issue_i.insn, cycle: cycle});
        end
      end

      // Match each report with the oldest accepted instruction
      if (report_valid_i && report_ready_i) begin
        check_report_tag(report_i.tag, report_i.status != RPT_DONE);
      end

      // Place every allocated iid in program order
      if (alloc_fire) begin
        slot_t slot;
        slot = '{default: '0};
        slot.live = 1'b1;
        slot.internal = alloc_internal;
        slot.discarded = was_dropping;
        if (alloc_internal) begin
          slot.key = 2 * longint'(last_alloc_seq) + 1;
          orphans.push_back(alloc_iid);
        end else if (!tag_known[alloc_tag]) begin
          fail($sformatf("iid %0d allocated for tag %0d, which was never issued", alloc_iid,
                         alloc_tag));
        end else begin
          longint unsigned seq;
          seq = tag_seq[alloc_tag];
          if (seq <= last_alloc_seq) begin
            fail($sformatf("iid %0d allocated for issue %0d after issue %0d", alloc_iid, seq,
                           last_alloc_seq));
          end
          last_alloc_seq = seq;
          slot.key = 2 * longint'(seq);
          slot.owner = seq;
          slot.owner_known = 1'b1;
          slot.discarded |= tag_dropped[alloc_tag];
          if (!dut_flags.exists(seq)) begin
            dut_flags[seq] = '{allocated: 1'b1, own_done: 1'b0, open_parts: 0, flags: '0};
          end

          // Give the internal entries before it to this instruction
          foreach (orphans[i]) begin
            if (slots[orphans[i]].discarded) continue;
            slots[orphans[i]].owner = seq;
            slots[orphans[i]].owner_known = 1'b1;
            if (slots[orphans[i]].early_done) dut_flags[seq].flags |= slots[orphans[i]].early_flags;
            else dut_flags[seq].open_parts++;
          end
          orphans.delete();
        end
        slots[alloc_iid] = slot;
      end

      // Take reports, and on a trap discard every younger instruction
      if (report_valid_i && report_ready_i && tag_known[report_i.tag]) begin
        longint unsigned seq;
        seq = tag_seq[report_i.tag];
        foreach (unreported[i]) begin
          if (unreported[i].seq == seq) begin
            unreported.delete(i);
            break;
          end
        end
        if (report_i.status != RPT_DONE) begin
          for (int i = unreported.size() - 1; i >= 0; i--) begin
            if (unreported[i].seq > seq) unreported.delete(i);
          end
          foreach (slots[i]) if (slots[i].live && slots[i].key > 2 * longint'(seq)) begin
            slots[i].discarded = 1'b1;
          end
          orphans.delete();
          dropping = 1'b1;
        end
      end

      // Start the writes of the store path in AW order
      if (store_fire) begin
        aw_queue.push_back(store_fire_iid);
        w_queue.push_back(store_fire_iid);
      end

      // Check register-file writes at the bank ports, one cycle after their writeback grant
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        done_t taken[$];
        taken.delete();
        for (int source = 0; source < NumSources; source++) begin
          if (!wb_done[lane][source]) continue;
          if (lane_queue[lane][source].size() == 0) begin
            fail($sformatf("lane %0d writeback source %0d done with no micro-op or raw write",
                           lane, source));
            continue;
          end
          taken.push_back('{iid: lane_queue[lane][source].pop_front(),
                            word: wb_word[lane][source],
                            absorbed: wb_absorbed[lane][source]});
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          word_idx_t word;
          bit found;
          if (!bank_write[lane][bank]) continue;
          word  = bank_word(bank, bank_row[lane][bank]);
          found = 1'b0;
          foreach (granted_last[lane][i]) begin
            automatic done_t grant = granted_last[lane][i];
            if (!found && grant.word == word && !grant.absorbed) begin
              found = 1'b1;
              rf_writes++;
              check_write(grant.iid, $sformatf("lane %0d write of word %0d", lane, word));
            end
          end
          if (!found) fail($sformatf("lane %0d bank %0d write of word %0d with no writeback",
                                     lane, bank, word));
        end
        granted_last[lane] = taken;
      end

      // Check AW requests and W beats in the cycle they are first valid
      if (axi_req_i.aw_valid && !aw_seen) begin
        aw_count++;
        if (aw_queue.size() == 0) fail("AW request with no write started in the store path");
        else check_write(aw_queue[0], $sformatf("AW to %h", axi_req_i.aw.addr));
      end
      aw_seen = axi_req_i.aw_valid && !axi_resp_i.aw_ready;
      if (axi_req_i.aw_valid && axi_resp_i.aw_ready && aw_queue.size() > 0) begin
        void'(aw_queue.pop_front());
      end
      if (axi_req_i.w_valid && !w_seen) begin
        w_count++;
        if (w_queue.size() == 0) fail("W beat with no write started in the store path");
        else check_write(w_queue[0], "W beat");
      end
      w_seen = axi_req_i.w_valid && !axi_resp_i.w_ready;
      if (axi_req_i.w_valid && axi_resp_i.w_ready && axi_req_i.w.last && w_queue.size() > 0) begin
        void'(w_queue.pop_front());
      end

      // Collect FP flags of completions, giving those of internal entries to their instruction
      if (complete_valid && slots[complete.iid].live && !slots[complete.iid].discarded) begin
        slot_t slot;
        slot = slots[complete.iid];
        if (!slot.internal) begin
          add_flags(slot.owner, 5'(complete.fflags), 1'b1);
        end else if (slot.owner_known) begin
          add_flags(slot.owner, 5'(complete.fflags), 1'b0);
        end else begin
          slots[complete.iid].early_done = 1'b1;
          slots[complete.iid].early_flags = 5'(complete.fflags);
        end
      end

      // Follow the discards of the block as well
      for (int i = 0; i < WINDOW_DEPTH; i++) if (discard[i]) slots[i].discarded = 1'b1;

      // Queue the writers that enter the lanes this cycle
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int port = 0; port < 3; port++) begin
          if (uop_valid[port]) lane_queue[lane][port].push_back(uop_iid[port]);
        end
        if (lsu_wr_valid) lane_queue[lane][SourceLsu].push_back(lsu_wr_iid[lane]);
        if (xln_wr_valid) lane_queue[lane][SourceXln].push_back(xln_wr_iid[lane]);
      end
    end
  end

endmodule

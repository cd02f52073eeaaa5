// Core issue and report model

// Controls, called hierarchically from the testbench:
//   load(stream)                   replace the stream and restart at its first instruction
//   append(entry)                  add one instruction at the end of the stream
//   set_seed(seed)
//   set_max_unreported(count)      instructions issued and not yet reported, default 32
//   set_issue_gaps(pct)            probability in percent of an idle issue cycle
//   set_report_stalls(pct)         probability in percent of report_ready_o low
//   set_flush_delay(cycles)        extra cycles between a trap report and the flush pulse
//   set_issue_in_reset(on)         present the next instruction while reset is asserted
//   set_extra_flushes(with_report, stray_pct)
//                                  also pulse flush in the trap report's own cycle, and at random
//                                  times outside a trap, both of which the block must ignore
//   set_single_step(on)            issue a stream instruction only against a step credit
//   set_hold_through_trap(on)      keep the presented instruction valid across a trap report, so
//                                  the block accepts and discards it, and withdraw it only in the
//                                  flush cycle
//   grant_step()                   allow one more stream instruction in single-step mode
//   finished()                     every instruction issued and reported
//   quiet()                        nothing presented, in flight, injected or waiting for flush
// Each report handshake appends its instruction and report to retired[], which the checker drains.

module spw_core_bfm
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic issue_valid_o,
    input logic issue_ready_i,
    output issue_t issue_o,
    input logic report_valid_i,
    output logic report_ready_o,
    input report_t report_i,
    output logic flush_o
);

  typedef struct {
    tb_insn_t entry;
    int index;
    tag_t tag;
  } inflight_t;

  typedef enum logic [1:0] {
    CoreRun,
    CoreTrap,
    CoreFlushed
  } core_state_e;

  // Configuration
  int unsigned max_unreported = 32;
  int unsigned issue_gap_pct = 0;
  int unsigned report_stall_pct = 0;
  int unsigned flush_delay = 0;
  int unsigned max_retries = 4;
  bit issue_in_reset = 1'b0;
  bit flush_with_report = 1'b0;
  int unsigned stray_flush_pct = 0;
  bit single_step = 1'b0;
  bit hold_through_trap = 1'b0;
  int unsigned step_credit = 0;
  longint unsigned rng_state = 64'hbb67_ae85_84ca_a73b;

  // Program and progress
  tb_program_t stream;
  tb_insn_t injected[$];
  int pc = 0;
  inflight_t inflight[$];
  tb_retired_t retired[$];
  core_state_e state = CoreRun;
  int unsigned flush_countdown = 0;
  tag_t next_tag = '0;
  int current_index = -1;
  tb_insn_t current_entry;
  int last_trap_index = -1;
  longint unsigned last_trap_vstart = 0;
  int unsigned retry_count = 0;
  longint unsigned cycle = 0;
  bit stale = 1'b0;

  // Statistics
  longint unsigned issued_count = 0;
  longint unsigned report_count = 0;
  longint unsigned trap_count = 0;
  longint unsigned discard_count = 0;
  longint unsigned protocol_errors = 0;
  longint unsigned extra_flush_count = 0;
  longint unsigned stale_accept_count = 0;
  longint unsigned first_issue_cycle = 0;
  longint unsigned last_report_cycle = 0;

  logic issue_valid_q;
  issue_t issue_q;
  logic report_ready_q;
  logic flush_q;

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign report_ready_o = rst_ni && report_ready_q;
  assign flush_o = rst_ni && (flush_q || (flush_with_report && report_valid_i && report_ready_q
                                           && report_i.status != RPT_DONE));

  // Random source
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  // Controls
  function automatic void set_seed(longint unsigned seed);
    rng_state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
  endfunction

  function automatic void set_max_unreported(int unsigned count);
    max_unreported = (count < 1) ? 1 : count;
  endfunction

  function automatic void set_issue_gaps(int unsigned pct);
    issue_gap_pct = pct;
  endfunction

  function automatic void set_report_stalls(int unsigned pct);
    report_stall_pct = pct;
  endfunction

  function automatic void set_flush_delay(int unsigned cycles);
    flush_delay = cycles;
  endfunction

  function automatic void set_issue_in_reset(bit on);
    issue_in_reset = on;
  endfunction

  function automatic void set_extra_flushes(bit with_report, int unsigned stray_pct);
    flush_with_report = with_report;
    stray_flush_pct   = stray_pct;
  endfunction

  function automatic void set_single_step(bit on);
    single_step = on;
    step_credit = 0;
  endfunction

  function automatic void set_hold_through_trap(bit on);
    hold_through_trap = on;
  endfunction

  function automatic void grant_step();
    step_credit++;
  endfunction

  function automatic void load(tb_program_t instructions);
    stream = instructions;
    injected.delete();
    pc = 0;
    last_trap_index = -1;
    retry_count = 0;
  endfunction

  function automatic void append(tb_insn_t entry);
    stream.push_back(entry);
  endfunction

  function automatic bit finished();
    return pc >= stream.size() && injected.size() == 0 && inflight.size() == 0
        && state == CoreRun && !issue_valid_q;
  endfunction

  function automatic bit quiet();
    return injected.size() == 0 && inflight.size() == 0 && state == CoreRun && !issue_valid_q;
  endfunction

  function automatic issue_t to_issue(tb_insn_t entry, tag_t tag);
    issue_t issue;
    issue.insn = entry.insn;
    issue.rs1  = entry.rs1;
    issue.rs2  = entry.rs2;
    issue.frs1 = entry.frs1;
    issue.tag  = tag;
    return issue;
  endfunction

  // Choose where the stream resumes after a trap at stream index
  function automatic void resume_after_trap(inflight_t head, report_t report);
    bit misaligned;
    bit same_place;
    misaligned = report.cause == CAUSE_LOAD_MISALIGNED || report.cause == CAUSE_STORE_MISALIGNED;
    same_place = head.index == last_trap_index && longint'(report.vstart) == last_trap_vstart;
    retry_count = same_place ? retry_count + 1 : 0;
    last_trap_index = head.index;
    last_trap_vstart = longint'(report.vstart);
    injected.delete();
    if (head.index < 0) return;

    // Resume a faulting memory instruction at its recorded vstart
    if (report.status == RPT_MEM_TRAP && !misaligned && retry_count < max_retries) begin
      pc = head.index;
      return;
    end

    // Skip an illegal or misaligned instruction as a handler that emulates it would
    pc = head.index + 1;
    if (report.status == RPT_MEM_TRAP) begin
      injected.push_back(csr_op("csrrwi", CsrVstart, 0, 0));
    end
  endfunction

  // Issue, report and flush
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight.delete();
      injected.delete();
      state = CoreRun;
      flush_countdown = 0;
      current_index = -1;
      stale = 1'b0;
      flush_q <= 1'b0;
      report_ready_q <= 1'b0;
      if (issue_in_reset && pc < stream.size()) begin
        current_entry = stream[pc];
        current_index = pc;
        issue_valid_q <= 1'b1;
        issue_q <= to_issue(stream[pc], next_tag);
      end else begin
        issue_valid_q <= 1'b0;
        issue_q <= '0;
      end
    end else begin
      bit presenting;
      cycle++;
      presenting = issue_valid_q;

      // Count an instruction taken after a trap report as discarded, because the block drops it
      if (issue_valid_q && issue_ready_i && stale) begin
        stale_accept_count++;
        discard_count++;
        next_tag   = issue_q.tag + 1'b1;
        presenting = 1'b0;
        stale      = 1'b0;
      end

      // Take the issue handshake
      if (issue_valid_q && issue_ready_i && presenting) begin
        inflight_t accepted;
        accepted.entry = current_entry;
        accepted.index = current_index;
        accepted.tag   = issue_q.tag;
        inflight.push_back(accepted);
        if (current_index >= 0) pc = current_index + 1;
        else void'(injected.pop_front());
        if (issued_count == 0) first_issue_cycle = cycle;
        issued_count++;
        next_tag   = issue_q.tag + 1'b1;
        presenting = 1'b0;
      end

      // Take the report handshake
      if (report_valid_i && report_ready_q) begin
        report_count++;
        last_report_cycle = cycle;
        if (inflight.size() == 0) begin
          protocol_errors++;
          $error("core: report of tag %0d with nothing in flight", report_i.tag);
        end else begin
          inflight_t   head;
          tb_retired_t record;
          head = inflight.pop_front();
          if (report_i.tag != head.tag) begin
            protocol_errors++;
            $error("core: report tag %0d, expected %0d (%s)", report_i.tag, head.tag,
                   head.entry.text);
          end
          record.entry  = head.entry;
          record.index  = head.index;
          record.report = report_i;
          record.cycle  = cycle;
          retired.push_back(record);
          if (report_i.status != RPT_DONE) begin
            trap_count++;
            discard_count += inflight.size();
            inflight.delete();
            resume_after_trap(head, report_i);
            state = CoreTrap;
            flush_countdown = flush_delay;
            if (hold_through_trap && presenting) stale = 1'b1;
            else presenting = 1'b0;
          end
        end
      end

      // Pulse flush once per trap report, in a later cycle
      flush_q <= 1'b0;
      if (state == CoreTrap) begin
        if (flush_countdown == 0) begin
          flush_q <= 1'b1;
          state = CoreFlushed;

          // Withdraw a held instruction of the old stream with the flush, since the next one
          // presented is the first of the new stream
          if (stale) begin
            presenting = 1'b0;
            stale = 1'b0;
          end
        end else begin
          flush_countdown--;
        end
      end else if (state == CoreFlushed) begin
        state = CoreRun;
      end else if (stray_flush_pct != 0 && (next_random() % 100) < stray_flush_pct) begin
        flush_q <= 1'b1;
        extra_flush_count++;
      end

      // Present the next instruction, holding one that was not taken
      if (!presenting) begin
        issue_valid_q <= 1'b0;
        if (state == CoreRun && inflight.size() < max_unreported
            && (next_random() % 100) >= issue_gap_pct) begin
          if (injected.size() > 0) begin
            current_entry = injected[0];
            current_index = -1;
            issue_valid_q <= 1'b1;
            issue_q <= to_issue(current_entry, next_tag);
          end else if (pc < stream.size() && (!single_step || step_credit > 0)) begin
            if (single_step) step_credit--;
            current_entry = stream[pc];
            current_index = pc;
            issue_valid_q <= 1'b1;
            issue_q <= to_issue(current_entry, next_tag);
          end
        end
      end

      report_ready_q <= (next_random() % 100) >= report_stall_pct;
    end
  end

  // Hold valid and payload until accepted. The only withdrawals are at a trap report, or in the
  // flush cycle when the instruction is held through the trap.
  logic trap_taken;
  assign trap_taken = report_valid_i && report_ready_q && report_i.status != RPT_DONE;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && !issue_ready_i && (hold_through_trap || !trap_taken) |=>
                   flush_o || (issue_valid_o && $stable(issue_o)))
  else $error("core: issue payload changed or withdrawn before it was accepted");

endmodule

// Dispatch unit testbench

module tb_spw_dispatch;

  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_dispatch_tb_pkg::*;

  localparam int Timeout = 3000;
  localparam int SweepCount = 100000;
  localparam int IssueDepth = spw_dispatch_pkg::ISSUE_DEPTH;

  logic clk;
  logic rst_n;
  longint cycle;

  // DUT ports
  logic issue_valid;
  logic issue_ready;
  issue_t issue_data;
  logic report_valid;
  logic report_ready;
  report_t report;
  logic flush;
  logic insn_valid;
  logic insn_ready;
  vinsn_t insn;
  logic mem_valid;
  logic mem_ready;
  mem_insn_t mem;
  logic mem_in_dispatch;
  logic [3:0] stores_in_dispatch;
  logic mem_report_valid;
  mem_report_t mem_report;
  logic complete_valid;
  complete_t complete;
  logic scalar_valid;
  scalar_result_t scalar;
  iid_mask_t permit;
  iid_mask_t discard;
  err_record_t err_record;
  logic err_clear;

  spw_dispatch dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .issue_valid_i(issue_valid),
      .issue_ready_o(issue_ready),
      .issue_i(issue_data),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o(report),
      .flush_i(flush),
      .insn_valid_o(insn_valid),
      .insn_ready_i(insn_ready),
      .insn_o(insn),
      .mem_valid_o(mem_valid),
      .mem_ready_i(mem_ready),
      .mem_o(mem),
      .mem_in_dispatch_o(mem_in_dispatch),
      .stores_in_dispatch_o(stores_in_dispatch),
      .mem_report_valid_i(mem_report_valid),
      .mem_report_i(mem_report),
      .complete_valid_i(complete_valid),
      .complete_i(complete),
      .scalar_valid_i(scalar_valid),
      .scalar_i(scalar),
      .permit_o(permit),
      .discard_o(discard),
      .err_record_i(err_record),
      .err_clear_o(err_clear)
  );

  // Test bookkeeping
  int passed;
  int failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
      if (failed >= 50) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "dispatch: too many failures, stopping");
      end
    end
  endtask

  // Stop at the first failure under +stop_on_fail
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "dispatch: stopped at the first failure");
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Core model: issue queue, report capture and flush
  // ---------------------------------------------------------------------------

  issue_t issue_queue[$];
  longint issue_cycle[$];
  report_t reports[$];
  longint report_cycle[$];
  tag_t next_tag;
  int report_ready_pct;
  int flush_delay;
  bit flush_same_cycle;
  bit hold_issue;
  int flush_countdown;
  logic flush_q;
  logic manual_flush;
  logic trap_handshake;

  assign trap_handshake = report_valid && report_ready && (report.status != RPT_DONE);
  assign flush = flush_q || manual_flush || (flush_same_cycle && trap_handshake);

  always @(posedge clk) begin
    // Present the queue head also in reset, so the first cycles after reset see a valid issue
    if (issue_valid && issue_ready) begin
      issue_cycle.push_back(cycle);
      void'(issue_queue.pop_front());
    end
    if (issue_queue.size() > 0 && !hold_issue) begin
      issue_valid <= 1'b1;
      issue_data  <= issue_queue[0];
    end else begin
      issue_valid <= 1'b0;
    end

    if (!rst_n) begin
      report_ready <= 1'b0;
      flush_q <= 1'b0;
      flush_countdown <= 0;
    end else begin

      // Report handshake
      if (report_valid && report_ready) begin
        reports.push_back(report);
        report_cycle.push_back(cycle);
      end
      report_ready <= ($urandom_range(99) < report_ready_pct);

      // Flush a trap report after the programmed delay
      flush_q <= 1'b0;
      if (trap_handshake && !flush_same_cycle) begin
        flush_countdown <= flush_delay;
      end else if (flush_countdown > 0) begin
        flush_countdown <= flush_countdown - 1;
        flush_q <= (flush_countdown == 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer, LSU and permute model
  // ---------------------------------------------------------------------------

  typedef enum int {
    EV_COMPLETE,
    EV_MEM_REPORT,
    EV_SCALAR
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    iid_t iid;
    longint due;
    fflags_t fflags;
    logic vxsat;
    mem_report_t report;
    xlen_t value;
  } event_t;

  typedef struct {
    vinsn_t insn;
    logic has_mem;
    mem_insn_t mem;
    longint when;
  } sent_t;

  event_t events[$];
  sent_t sent_log[$];
  int insn_ready_pct;
  int mem_ready_pct;
  int max_delay;
  bit hold_complete;

  // One-shot overrides for the next non-reshuffle instruction sent
  int next_complete_delay;
  fflags_t next_fflags;
  logic next_vxsat;
  bit next_mem_fault;
  mem_report_t next_mem_report;

  // Schedule an event
  function automatic void schedule(input event_kind_e kind, input iid_t iid, input longint due,
                                   input fflags_t flags, input mem_report_t mem_rpt,
                                   input xlen_t value);
    event_t item;
    item.kind = kind;
    item.iid = iid;
    item.due = due;
    item.fflags = flags;
    item.vxsat = 1'b0;
    item.report = mem_rpt;
    item.value = value;
    events.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      insn_ready <= 1'b0;
      mem_ready <= 1'b0;
      complete_valid <= 1'b0;
      mem_report_valid <= 1'b0;
      scalar_valid <= 1'b0;
      events.delete();
    end else begin
      int picked[3];
      longint delay;
      longint report_due;
      mem_report_t mem_rpt;

      // Drop events of discarded instructions
      if (discard != '0) begin
        for (int i = events.size() - 1; i >= 0; i--) begin
          if (discard[events[i].iid]) begin
            events.delete(i);
          end
        end
      end

      // Accept an instruction and plan its results
      if (insn_valid && insn_ready) begin
        sent_t entry;
        entry.insn = insn;
        entry.has_mem = mem_valid && mem_ready;
        entry.mem = mem;
        entry.when = cycle;
        sent_log.push_back(entry);
        delay = 1 + $urandom_range(max_delay);
        if (insn.unit == UNIT_XLANE && insn.op == XLN_RESHUFFLE) begin
          schedule(EV_COMPLETE, insn.iid, cycle + delay, '0, '0, '0);
        end else begin
          fflags_t flags;
          logic vxsat;
          flags = next_fflags;
          vxsat = next_vxsat;
          if (next_complete_delay > 0) begin
            delay = next_complete_delay;
          end
          next_fflags = '0;
          next_vxsat = 1'b0;
          next_complete_delay = 0;
          if (insn.unit == UNIT_LOAD || insn.unit == UNIT_STORE) begin
            mem_rpt = '0;
            mem_rpt.iid = insn.iid;
            if (next_mem_fault) begin
              mem_rpt = next_mem_report;
              mem_rpt.iid = insn.iid;
              next_mem_fault = 1'b0;
            end
            report_due = cycle + 1 + $urandom_range(max_delay);
            schedule(EV_MEM_REPORT, insn.iid, report_due, '0, mem_rpt, '0);
            schedule(EV_COMPLETE, insn.iid, report_due + delay, flags, '0, '0);
          end else if (insn.unit == UNIT_XLANE
                       && (insn.op == XLN_MV_X_S || insn.op == XLN_FMV_F_S
                           || insn.op == XLN_CPOP || insn.op == XLN_FIRST)) begin
            report_due = cycle + 1 + $urandom_range(max_delay);
            schedule(EV_SCALAR, insn.iid, report_due, '0, '0,
                     64'hf00d_0000_0000_0000 | xlen_t'(insn.iid));
            schedule(EV_COMPLETE, insn.iid, report_due + delay, flags, '0, '0);
          end else begin
            schedule(EV_COMPLETE, insn.iid, cycle + delay, flags, '0, '0);
          end

          // Attach the saturation to the completion planned last
          events[events.size()-1].vxsat = vxsat;
        end
      end

      // Present one due event per channel, picked at random among the due ones
      complete_valid <= 1'b0;
      mem_report_valid <= 1'b0;
      scalar_valid <= 1'b0;
      picked[EV_COMPLETE] = -1;
      picked[EV_MEM_REPORT] = -1;
      picked[EV_SCALAR] = -1;
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].due <= cycle && !(hold_complete && events[i].kind == EV_COMPLETE)) begin
          if (picked[events[i].kind] < 0 || $urandom_range(1) == 0) begin
            picked[events[i].kind] = i;
          end
        end
      end
      if (picked[EV_COMPLETE] >= 0) begin
        complete_valid <= 1'b1;
        complete.iid <= events[picked[EV_COMPLETE]].iid;
        complete.fflags <= events[picked[EV_COMPLETE]].fflags;
        complete.vxsat <= events[picked[EV_COMPLETE]].vxsat;
      end
      if (picked[EV_MEM_REPORT] >= 0) begin
        mem_report_valid <= 1'b1;
        mem_report <= events[picked[EV_MEM_REPORT]].report;
      end
      if (picked[EV_SCALAR] >= 0) begin
        scalar_valid <= 1'b1;
        scalar.iid   <= events[picked[EV_SCALAR]].iid;
        scalar.value <= events[picked[EV_SCALAR]].value;
      end
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (i == picked[EV_COMPLETE] || i == picked[EV_MEM_REPORT] || i == picked[EV_SCALAR]) begin
          events.delete(i);
        end
      end

      insn_ready <= ($urandom_range(99) < insn_ready_pct);
      mem_ready  <= ($urandom_range(99) < mem_ready_pct);
    end
  end

  // Optional event trace
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (insn_valid && insn_ready) begin
        $display("trace %0d: send iid %0d unit %0d op %0d", cycle, insn.iid, insn.unit, insn.op);
      end
      if (complete_valid) begin
        $display("trace %0d: complete iid %0d", cycle, complete.iid);
      end
      if (dut.alloc_valid && dut.alloc_ready) begin
        $display("trace %0d: alloc iid %0d kind %0d", cycle, dut.alloc_iid, dut.exe_q.kind);
      end
      if (discard != '0) begin
        $display("trace %0d: discard %b", cycle, discard);
      end
      if (report_valid && report_ready) begin
        $display("trace %0d: report tag %0d status %0d", cycle, report.tag, report.status);
      end
    end
  end

  // Register stage order, issue FIFO fill and memory instructions held in dispatch
  iid_t staged_iids[$];
  int fifo_monitor_errors;
  int fifo_monitor_sends;
  int fifo_full_cycles;
  int fifo_empty_cycles;
  int ready_falls;
  bit ready_prev;
  bit check_held;
  int held_mem;
  int held_stores;

  function automatic void fifo_monitor_clear();
    fifo_monitor_errors = 0;
    fifo_monitor_sends = 0;
    fifo_full_cycles = 0;
    fifo_empty_cycles = 0;
    ready_falls = 0;
  endfunction

  function automatic bit is_mem_word(input logic [31:0] word);
    return word[6:0] == LOAD_FP || word[6:0] == STORE_FP;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      staged_iids.delete();
      ready_prev <= 1'b0;
    end else begin
      int handshake_mem;
      int handshake_stores;

      // Compare every send with the order the register stage was filled in
      if (dut.drop) begin
        staged_iids.delete();
      end else begin
        if (insn_valid && insn_ready) begin
          fifo_monitor_sends++;
          if (staged_iids.size() == 0 || staged_iids[0] != insn.iid) begin
            fifo_monitor_errors++;
            $display("FAIL at cycle %0d: iid %0d sent out of order or never staged", cycle,
                     insn.iid);
          end else begin
            void'(staged_iids.pop_front());
          end
          if ((mem_valid && mem_ready) != (insn.unit == UNIT_LOAD || insn.unit == UNIT_STORE)) begin
            fifo_monitor_errors++;
            $display("FAIL at cycle %0d: iid %0d left without its LSU half", cycle, insn.iid);
          end
        end
        if (dut.send_push) begin
          staged_iids.push_back(dut.alloc_iid);
        end
      end

      // Count fill extremes and falls of ready that the core sees with valid high
      if (dut.issue_fill == IssueDepth) fifo_full_cycles++;
      if (dut.issue_fill == 0) fifo_empty_cycles++;
      if (ready_prev && !issue_ready && issue_valid) ready_falls++;
      ready_prev <= issue_ready;

      // Memory instructions from their issue handshake until the LSU takes them
      handshake_mem = (issue_valid && issue_ready && is_mem_word(issue_data.insn)) ? 1 : 0;
      handshake_stores = (issue_valid && issue_ready && issue_data.insn[6:0] == STORE_FP) ? 1 : 0;
      if (check_held) begin
        if (int'(stores_in_dispatch) != held_stores + handshake_stores
            || mem_in_dispatch != (held_mem + handshake_mem != 0)) begin
          fifo_monitor_errors++;
          $display("FAIL at cycle %0d: %0d stores and %0d memory instructions held, port says %0d and %0d",
                   cycle, held_stores + handshake_stores, held_mem + handshake_mem,
                   stores_in_dispatch, mem_in_dispatch);
        end
      end
      held_mem = held_mem + handshake_mem - ((mem_valid && mem_ready) ? 1 : 0);
      held_stores = held_stores + handshake_stores
          - ((mem_valid && mem_ready && mem.is_store) ? 1 : 0);
    end
  end

  // Decode verdicts probed for the sweep
  logic [31:0] probe_insn;
  logic probe_legal;
  logic probe_supported;

  always @(posedge clk) begin
    if (dut.dec_valid_q && dut.dec_move) begin
      probe_insn <= dut.dec_q.insn;
      probe_legal <= dut.u_decode_stage.legal_o;
      probe_supported <= dut.u_decode_stage.supported_o;
    end
  end

  // Discard pulses
  iid_mask_t discard_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      discard_seen <= discard_seen | discard;
    end
  end

  // Count reports that carry a vstart without a memory trap
  int stray_vstart_count;

  always @(posedge clk) begin
    if (rst_n && report_valid && report_ready && report.status != RPT_MEM_TRAP
        && report.vstart != '0) begin
      stray_vstart_count <= stray_vstart_count + 1;
      $display("FAIL at cycle %0d: report tag %0d status %0d carries vstart %0d", cycle,
               report.tag, report.status, report.vstart);
    end
  end

  // Error clear pulses
  int err_clear_count;

  always @(posedge clk) begin
    if (rst_n && err_clear) begin
      err_clear_count <= err_clear_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Pulse flush for one cycle outside any trap report
  task automatic pulse_flush();
    @(negedge clk);
    manual_flush = 1'b1;
    @(negedge clk);
    manual_flush = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    issue_queue.delete();
    issue_cycle.delete();
    clear_reports();
    sent_log.delete();
    next_tag = '0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Forget earlier reports
  function automatic void clear_reports();
    reports.delete();
    report_cycle.delete();
  endfunction

  // Queue one instruction for issue
  task automatic issue(input logic [31:0] word, input xlen_t rs1 = '0, input xlen_t rs2 = '0,
                       input xlen_t frs1 = '0);
    issue_t item;
    item.insn = word;
    item.rs1  = rs1;
    item.rs2  = rs2;
    item.frs1 = frs1;
    item.tag  = next_tag;
    next_tag  = next_tag + 1'b1;
    issue_queue.push_back(item);
  endtask

  // Wait until a number of reports has arrived
  task automatic wait_reports(input int count, input string what);
    int waited;
    waited = 0;
    while (reports.size() < count && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    check(reports.size() >= count, $sformatf(
          "%s: %0d reports expected, %0d seen (hang)", what, count, reports.size()));
    if (reports.size() < count) begin
      $display("  state: dec %0d exe %0d kind %0d alloc %0d report %0d free %0d drop %0d done %b",
               dut.dec_valid_q, dut.exe_valid_q, dut.exe_q.kind, dut.u_report_queue.alloc_ptr_q,
               dut.u_report_queue.report_ptr_q, dut.u_report_queue.free_ptr_q,
               dut.u_report_queue.drop_q, dut.u_report_queue.complete_q);
    end
  endtask

  // Issue one instruction alone and return its report, flushing after a trap
  task automatic run1(input logic [31:0] word, output report_t result, input xlen_t rs1 = '0,
                      input xlen_t rs2 = '0, input xlen_t frs1 = '0);
    clear_reports();
    issue(word, rs1, rs2, frs1);
    wait_reports(1, $sformatf("insn %08h", word));
    result = (reports.size() > 0) ? reports[0] : '0;
    if (result.status != RPT_DONE) begin
      wait_cycles(flush_delay + 2);
    end
  endtask

  // Wait until every instruction has completed
  task automatic drain(input string what);
    int waited;
    waited = 0;
    while ((dut.u_report_queue.free_ptr_q != dut.u_report_queue.alloc_ptr_q
            || events.size() > 0 || issue_queue.size() > 0) && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    check(waited < Timeout, {what, ": window drains"});
  endtask

  task automatic setvl(input int avl, input int sew, input int lmul_code, output int vl);
    report_t result;
    run1(vsetvli(5'd1, 5'd2, vtypei(sew, lmul_code)), result, xlen_t'(avl));
    vl = int'(result.result);
  endtask

  task automatic csr_read(input logic [11:0] number, output xlen_t value);
    report_t result;
    run1(csr(3'b010, number, 5'd0, 5'd1), result);
    check(result.status == RPT_DONE && result.result_valid, $sformatf(
          "csr read %03h is done", number));
    value = result.result;
  endtask

  task automatic csr_write(input logic [11:0] number, input xlen_t value);
    report_t result;
    run1(csr(3'b001, number, 5'd1, 5'd0), result, value);
    check(result.status == RPT_DONE, $sformatf("csr write %03h is done", number));
  endtask

  // Find the last sent instruction of a unit and op
  function automatic int find_sent(input unit_e unit, input uop_code_t op);
    for (int i = sent_log.size() - 1; i >= 0; i--) begin
      if (sent_log[i].insn.unit == unit && sent_log[i].insn.op == op) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Expect an instruction to be illegal or legal
  task automatic expect_verdict(input logic [31:0] word, input bit legal, input string what,
                                input xlen_t rs1 = '0, input xlen_t frs1 = '0);
    report_t result;
    run1(word, result, rs1, '0, frs1);
    if (legal) begin
      check(result.status == RPT_DONE, {what, ": legal"});
    end else begin
      check(
          result.status == RPT_ILLEGAL && result.cause == CAUSE_ILLEGAL_INSN
            && result.tval == xlen_t'(word),
          {what, ": illegal with cause 2 and tval"});
    end
  endtask

  `include "tb_spw_dispatch_directed.svh"
  `include "tb_spw_dispatch_sweep.svh"
  `include "tb_spw_dispatch_bf16.svh"
  `include "tb_spw_dispatch_zvb.svh"
  `include "tb_spw_dispatch_crypto.svh"

  initial begin
    passed = 0;
    failed = 0;
    trace = $test$plusargs("trace");
    cycle = 0;
    report_ready_pct = 100;
    insn_ready_pct = 100;
    mem_ready_pct = 100;
    max_delay = 4;
    flush_delay = 1;
    flush_same_cycle = 1'b0;
    hold_issue = 1'b0;
    hold_complete = 1'b0;
    next_complete_delay = 0;
    next_fflags = '0;
    next_vxsat = 1'b0;
    next_mem_fault = 1'b0;
    err_clear_count = 0;
    stray_vstart_count = 0;
    err_record = '0;
    rst_n = 1'b0;
    issue_valid = 1'b0;
    manual_flush = 1'b0;
    discard_seen = '0;
    check_held = 1'b0;
    held_mem = 0;
    held_stores = 0;
    fifo_monitor_clear();

    $display("dispatch: directed tests");
    run_directed();
    $display("dispatch: encoding sweep");
    run_sweep();
    test_reshuffle_commit();
    test_conversion_frm();
    test_fof_hold();
    test_reduction_split();
    run_bf16();
    run_zvb();
    run_crypto();
    check(stray_vstart_count == 0, $sformatf(
          "%0d reports without a memory trap carried a nonzero vstart", stray_vstart_count));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "dispatch: failures");
    end
    $finish;
  end

endmodule

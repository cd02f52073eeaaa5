// Sparwood-VPU top-level testbench

module tb_top;

  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_tb_pkg::*;
  import spw_ref_pkg::*;

  // Virtual memory map of the tests
  localparam longint unsigned DataBase = 64'h0000_0000_1000_0000;
  localparam longint unsigned DataPages = 16;
  localparam longint unsigned InitBase = 64'h0000_0000_2000_0000;
  localparam longint unsigned DumpBase = 64'h0000_0000_3000_0000;
  localparam longint unsigned DumpBytes = 2048;
  localparam int unsigned MaxPrinted = 20;
  localparam int unsigned HangCycles = 20000;
  localparam int unsigned DrainCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Core boundary
  logic issue_valid;
  logic issue_ready;
  issue_t issue;
  logic report_valid;
  logic report_ready;
  report_t report;
  logic flush;
  logic tlb_req_valid;
  logic tlb_req_ready;
  tlb_req_t tlb_req;
  logic tlb_resp_valid;
  tlb_resp_t tlb_resp;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  logic drain_req = 1'b0;
  logic drain_ack;
  logic [5:0] store_count;
  logic err_irq;

  spw_vpu u_vpu (
      .clk_i(clk),
      .rst_ni(rst_n),
      .issue_valid_i(issue_valid),
      .issue_ready_o(issue_ready),
      .issue_i(issue),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o(report),
      .flush_i(flush),
      .tlb_req_valid_o(tlb_req_valid),
      .tlb_req_ready_i(tlb_req_ready),
      .tlb_req_o(tlb_req),
      .tlb_resp_valid_i(tlb_resp_valid),
      .tlb_resp_i(tlb_resp),
      .axi_req_o(axi_req),
      .axi_resp_i(axi_resp),
      .drain_req_i(drain_req),
      .drain_ack_o(drain_ack),
      .store_count_o(store_count),
      .err_irq_o(err_irq)
  );

  spw_core_bfm u_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .issue_valid_o(issue_valid),
      .issue_ready_i(issue_ready),
      .issue_o(issue),
      .report_valid_i(report_valid),
      .report_ready_o(report_ready),
      .report_i(report),
      .flush_o(flush)
  );

  spw_tlb_bfm u_tlb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(tlb_req_valid),
      .req_ready_o(tlb_req_ready),
      .req_i(tlb_req),
      .resp_valid_o(tlb_resp_valid),
      .resp_o(tlb_resp)
  );

  spw_axi_mem_bfm u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_i(axi_req),
      .axi_resp_o(axi_resp)
  );

  // Reference model memory, kept apart from the DUT's memory
  class tb_mem_cb extends ref_mem_cb;
    tb_page_map  map;
    tb_mem_store dut_store;
    tb_mem_store model_store;

    function new(tb_page_map map, tb_mem_store dut_store, tb_mem_store model_store);
      this.map = map;
      this.dut_store = dut_store;
      this.model_store = model_store;
    endfunction

    virtual function int translate(longint unsigned vaddr, bit is_store,
                                   output longint unsigned paddr);
      return map.translate(vaddr, is_store, paddr);
    endfunction

    virtual function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = model_store.read_byte(paddr);
      return dut_store.byte_error(paddr);
    endfunction

    virtual function bit write_byte(longint unsigned paddr, byte unsigned value);
      if (dut_store.byte_error(paddr)) return 1'b1;
      model_store.write_byte(paddr, value);
      return 1'b0;
    endfunction
  endclass

  tb_mem_store model_mem = new();
  tb_mem_cb mem_cb;
  ref_model model;

  // Run state
  string test_name = "";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  int unsigned printed = 0;
  int unsigned dump_count = 0;
  bit fix_faults = 1'b1;
  bit check_enable = 1'b1;
  bit spike_check_enable = 1'b0;
  string early_reset_note = "";
  longint unsigned checked_reports = 0;

  always @(posedge clk) cycle++;

  // Record one mismatch, printing the first few in full
  function automatic void mismatch(string message);
    mismatches++;
    if (printed < MaxPrinted) begin
      printed++;
      $display("  MISMATCH [%0d] %s", cycle, message);
    end else if (printed == MaxPrinted) begin
      printed++;
      $display("  further mismatches are counted but not printed");
    end
  endfunction

  // Compare one report with the model, which steps the same instruction
  function automatic void check_report(tb_retired_t record);
    ref_report_t expected;
    report_t observed;
    string where;
    observed = record.report;
    expected = model.step(record.entry.insn, record.entry.rs1, record.entry.rs2, record.entry.frs1,
                          observed.tag);
    checked_reports++;
    where = $sformatf("tag %0d '%s' (%08h)", observed.tag, record.entry.text, record.entry.insn);
    if (observed.status != report_status_e'(expected.status)) begin
      mismatch($sformatf(
               "%s: status %0d, expected %0d (cause %0d, tval %h, vstart %0d)",
               where,
               observed.status,
               expected.status,
               expected.cause,
               expected.tval,
               expected.vstart
               ));
    end
    if (observed.status == expected.status && observed.status != RPT_DONE) begin
      if (observed.cause != expected.cause) begin
        mismatch($sformatf("%s: cause %0d, expected %0d", where, observed.cause, expected.cause));
      end
      if (observed.tval != expected.tval) begin
        mismatch($sformatf("%s: tval %h, expected %h", where, observed.tval, expected.tval));
      end
    end
    if (observed.status == expected.status && observed.vstart != vl_t'(expected.vstart)) begin
      mismatch($sformatf("%s: vstart %0d, expected %0d", where, observed.vstart, expected.vstart));
    end
    if (observed.result_valid != expected.result_valid) begin
      mismatch(
          $sformatf(
          "%s: result_valid %0d, expected %0d", where, observed.result_valid, expected.result_valid
          ));
    end else if (expected.result_valid && observed.result != expected.result) begin
      mismatch($sformatf("%s: result %h, expected %h", where, observed.result, expected.result));
    end

    // Map the faulting page as a handler would, so the re-issued instruction can proceed
    if (fix_faults && observed.status == RPT_MEM_TRAP
        && observed.cause != CAUSE_LOAD_MISALIGNED && observed.cause != CAUSE_STORE_MISALIGNED) begin
      u_tlb.map.set_fault(observed.tval >> PAGE_BITS, 0);
    end
  endfunction

  always @(negedge clk) begin
    while (u_core.retired.size() > 0) begin
      tb_retired_t record;
      record = u_core.retired.pop_front();
      if (check_enable) check_report(record);
      if (spike_check_enable) check_spike_result(record);
    end
  end

  // Boundary rules around reset, counting cycles since the release; the edge that first samples
  // the release sees 0
  int unsigned out_of_reset = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 0;
    else if (out_of_reset < 1000) out_of_reset <= out_of_reset + 1;
  end

  assert property (@(posedge clk) !rst_n || out_of_reset <= 1 |-> !(issue_valid && issue_ready))
  else $error("issue accepted in reset or in the first cycle after its release");
  assert property (@(posedge clk) rst_n && out_of_reset <= 1 |-> !report_valid)
  else $error("report valid in the first cycle after reset release");
  assert property (@(posedge clk) rst_n && out_of_reset <= 1 |-> !tlb_req_valid)
  else $error("translation request in the first cycle after reset release");
  assert property (@(posedge clk) rst_n && out_of_reset >= 8 |-> axi_req.r_ready && axi_req.b_ready)
  else $error("RREADY or BREADY low out of reset");
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && !report_ready |=> report_valid
                   && $stable(
      report
  ))
  else $error("report changed while waiting for ready");
  assert property (@(posedge clk) rst_n && out_of_reset >= 2 |-> !$isunknown(
      {
        issue_ready,
        report_valid,
        tlb_req_valid,
        axi_req.ar_valid,
        axi_req.aw_valid,
        axi_req.w_valid,
        drain_ack,
        err_irq,
        store_count
      }
  ))
  else $error("control output unknown out of reset");

  // Performance probes on the top-level nets
  bit probe_enable = 1'b0;
  longint unsigned fma_uop_cycles = 0;
  longint unsigned fma_first_cycle = 0;
  longint unsigned fma_last_cycle = 0;
  longint unsigned fma_busy_in_window = 0;
  longint unsigned fma_write_first = 0;
  longint unsigned fpu_uop_first = 0;
  longint unsigned ar_first = 0;
  longint unsigned w_last = 0;
  longint unsigned r_bytes = 0;
  longint unsigned w_bytes = 0;

  function automatic void clear_probes();
    fma_uop_cycles = 0;
    fma_first_cycle = 0;
    fma_last_cycle = 0;
    fma_write_first = 0;
    fpu_uop_first = 0;
    ar_first = 0;
    w_last = 0;
    r_bytes = 0;
    w_bytes = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && probe_enable) begin
      if (u_vpu.fma_uop_valid) begin
        fma_uop_cycles++;
        if (fma_first_cycle == 0) fma_first_cycle = cycle;
        fma_last_cycle = cycle;
      end
      if (fma_write_first == 0 && fma_first_cycle != 0) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (u_vpu.lane_report[lane].write_done[PORT_FMA] && fma_write_first == 0) begin
            fma_write_first = cycle;
          end
        end
      end
      if (u_vpu.fpu_uop_valid && fpu_uop_first == 0) fpu_uop_first = cycle;
      if (axi_req.ar_valid && axi_resp.ar_ready && ar_first == 0) ar_first = cycle;
      if (axi_resp.r_valid && axi_req.r_ready) r_bytes += EG_BYTES;
      if (axi_req.w_valid && axi_resp.w_ready) begin
        w_bytes += $countones(axi_req.w.strb);
        w_last = cycle;
      end
    end
  end

  // Reset and setup
  task automatic apply_reset(int unsigned cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Outputs must be idle while reset is asserted, also before any clock edge
  function automatic void check_outputs_in_reset(string when);
    if (issue_ready || report_valid || tlb_req_valid || axi_req.ar_valid || axi_req.aw_valid
        || axi_req.w_valid) begin
      mismatch($sformatf(
               "%s: issue_ready %b report_valid %b tlb_req_valid %b AR %b AW %b W %b",
               when,
               issue_ready,
               report_valid,
               tlb_req_valid,
               axi_req.ar_valid,
               axi_req.aw_valid,
               axi_req.w_valid
               ));
    end
  endfunction

  // Write one byte at a virtual address into both memories
  function automatic void preload(longint unsigned vaddr, byte unsigned value);
    longint unsigned paddr;
    void'(u_tlb.map.translate(vaddr, 1'b0, paddr));
    u_mem.store.write_byte(paddr, value);
    model_mem.write_byte(paddr, value);
  endfunction

  function automatic byte unsigned dut_byte_at(longint unsigned vaddr);
    longint unsigned paddr;
    void'(u_tlb.map.translate(vaddr, 1'b0, paddr));
    return u_mem.store.read_byte(paddr);
  endfunction

  // Start every register from memory, so the model and the DUT agree whatever reset left
  function automatic void add_prologue(ref tb_program_t stream);
    for (int i = 0; i < 32 * VLENB; i++) preload(InitBase + i, 8'($urandom));
    for (int group = 0; group < 4; group++) begin
      stream.push_back(vlre(8, 8, group * 8, InitBase + group * 8 * VLENB));
    end
  endfunction

  // Store every register to a fresh checkpoint area
  string dump_labels[$];

  function automatic void add_dump(ref tb_program_t stream);
    longint unsigned base;
    base = DumpBase + dump_count * DumpBytes;
    dump_count++;
    dump_labels.push_back((stream.size() > 0) ? stream[stream.size()-1].text : "start");
    for (int group = 0; group < 4; group++) begin
      stream.push_back(vsr(8, group * 8, base + group * 8 * VLENB));
    end
  endfunction

  // Compare the last checkpoint with the model's registers
  function automatic void compare_registers();
    longint unsigned base;
    int unsigned bad;
    if (dump_count == 0) return;
    base = DumpBase + (dump_count - 1) * DumpBytes;
    bad  = 0;
    for (int reg_index = 0; reg_index < 32; reg_index++) begin
      for (int j = 0; j < VLENB; j++) begin
        byte unsigned value;
        value = dut_byte_at(base + reg_index * VLENB + j);
        if (value != model.vreg[reg_index][j]) begin
          bad++;
          if (bad <= 8) begin
            mismatch(
                $sformatf(
                "v%0d byte %0d: %02h, expected %02h", reg_index, j, value, model.vreg[reg_index][j]
                ));
          end
        end
      end
    end
    if (bad > 8) mismatch($sformatf("%0d register bytes differ in all", bad));
  endfunction

  // Compare every byte either side has written
  function automatic void compare_memory();
    string lines[$];
    int unsigned bad;
    bad = u_mem.store.diff(model_mem, lines, 8);
    foreach (lines[i]) mismatch(lines[i]);
    if (bad > 8) mismatch($sformatf("%0d memory bytes differ in all", bad));
  endfunction

  // Find the first checkpoint at which the block and the model differ
  int unsigned trace_first = 0;

  function automatic void locate_divergence();
    for (int n = 0; n < dump_count; n++) begin
      int unsigned k;
      k = (n + trace_first) % dump_count;
      for (int i = 0; i < int'(DumpBytes); i++) begin
        longint unsigned paddr;
        void'(u_tlb.map.translate(DumpBase + k * DumpBytes + i, 1'b0, paddr));
        if (u_mem.store.read_byte(paddr) != model_mem.read_byte(paddr)) begin
          $display("  first divergence at checkpoint %0d, v%0d byte %0d, after '%s'", k, i / VLENB,
                   i % VLENB, dump_labels[k]);
          return;
        end
      end
    end
  endfunction

  // With +trace_every=N, store every register after each N instructions to find where a
  // difference starts
  function automatic tb_program_t traced(tb_program_t stream);
    tb_program_t result;
    int unsigned every;
    if (!$value$plusargs("trace_every=%d", every) || every == 0) return stream;
    trace_first = dump_count;
    foreach (stream[i]) begin
      result.push_back(stream[i]);
      if (i >= 4 && i % every == 0) add_dump(result);
    end
    return result;
  endfunction

  // Run a program to its end, then drain and compare
  task automatic run_program(tb_program_t stream, bit compare = 1'b1);
    stream = traced(stream);
    u_core.load(stream);
    wait_program(stream.size());
    drain();
    if (compare) begin
      compare_registers();
      compare_memory();
      check_quiet();
      if (mismatches != 0) locate_divergence();
    end
  endtask

  // Drain handshake, then every AXI transaction must have completed
  task automatic drain();
    int unsigned waited;
    bit ok;
    drain_req = 1'b1;
    waited = 0;
    while (!drain_ack && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!drain_ack) mismatch("drain never acknowledged");
    u_mem.wait_idle(100, ok);
    if (!ok) mismatch("AXI transactions outstanding after drain acknowledge");
    @(negedge clk);
    drain_req = 1'b0;
  endtask

  // Idle outputs once everything is reported and drained
  function automatic void check_quiet();
    if (store_count != 0) mismatch($sformatf("store count %0d when idle", store_count));
    if (err_irq != model.err_pending()) begin
      mismatch($sformatf("err_irq %0d, model error record %0d", err_irq, model.err_pending()));
    end
    if (!u_tlb.idle()) mismatch("translation lookups outstanding when idle");
  endfunction

  // Default environment: random latency and backpressure everywhere
  task automatic setup_random_env();
    u_mem.set_seed(seed * 7 + 1);
    u_tlb.set_seed(seed * 13 + 3);
    u_core.set_seed(seed * 17 + 5);
    u_mem.set_latency(1, 40);
    u_mem.set_backpressure(20, 20, 20, 20, 20);
    u_mem.set_reorder(1'b1);
    u_tlb.set_latency(2 + seed % 4);
    u_tlb.set_backpressure(15);
    u_core.set_issue_gaps(10);
    u_core.set_report_stalls(15);
    u_core.set_flush_delay(seed % 3);
  endtask

  // Measurement environment: fixed 30-cycle memory, 2-cycle TLB, issue every cycle
  task automatic setup_perf_env();
    u_mem.set_fixed_latency(30);
    u_tlb.set_latency(2);
    u_tlb.set_backpressure(0);
    u_core.set_issue_gaps(0);
    u_core.set_report_stalls(0);
    u_core.set_max_unreported(32);
  endtask

  task automatic start_test();
    process::self().srandom(seed);
    $display("test %s seed %0d", test_name, seed);
    mem_cb = new(u_tlb.map, u_mem.store, model_mem);
    model  = new(mem_cb);
    model.reset();
    dump_count = 0;
    apply_reset();
    repeat (2) @(negedge clk);
  endtask

  task automatic end_test();
    $display(
        "  %0d reports checked, %0d issued, %0d traps, %0d discarded, %0d AXI reads, %0d writes",
        checked_reports, u_core.issued_count, u_core.trap_count, u_core.discard_count,
        u_mem.read_count, u_mem.write_count);
    if (u_core.protocol_errors != 0) mismatch("report protocol errors in the core model");
    if (mismatches == 0 && checked_reports > 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      if (checked_reports == 0) $display("  no report was checked");
      $display("TEST FAILED %s: %0d mismatches", test_name, mismatches);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  `include "spw_top_tests.svh"

  // Hold assertions off until reset has reached every flop, because the block's own reset-time
  // checks would otherwise see the random start state at the first edge
  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    $asserton;
  end

  // Assert reset with an edge before the first clock, so the asynchronous reset acts at once
  initial begin
    #1 rst_n = 1'b0;
    #1 begin
      if (issue_ready || report_valid || tlb_req_valid || axi_req.ar_valid || axi_req.aw_valid
          || axi_req.w_valid) begin
        early_reset_note = $sformatf(
            {
              "outputs 1 time unit after reset assertion from random state,",
              " before a clock edge: issue_ready %b report_valid %b",
              " tlb_req_valid %b AR %b AW %b W %b"
            },
            issue_ready,
            report_valid,
            tlb_req_valid,
            axi_req.ar_valid,
            axi_req.aw_valid,
            axi_req.w_valid
        );
      end
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    start_test();
    run_named_test(test_name);
    end_test();
  end

endmodule

// Spike trace replayed into the VPU

module tb_sw_replay;

  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_tb_pkg::*;
  import spw_sw_trace_pkg::*;

  // Register dump area, away from the program image
  localparam longint unsigned DumpBase = 64'h0000_0000_9000_0000;
  localparam int unsigned DumpGroups = 4;
  localparam int unsigned MaxPrinted = 20;
  localparam int unsigned RunCycles = 200000;
  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned ProgressCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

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

  int unsigned mismatches = 0;
  int unsigned printed = 0;

  function automatic void mismatch(string message);
    mismatches++;
    if (printed < MaxPrinted) begin
      printed++;
      $display("  MISMATCH %s", message);
    end
  endfunction

  function automatic longint unsigned physical(longint unsigned vaddr, bit is_store);
    longint unsigned paddr;
    void'(u_tlb.map.translate(vaddr, is_store, paddr));
    return paddr;
  endfunction

  function automatic logic [511:0] dumped_vreg(int unsigned number);
    logic [511:0] value;
    for (int j = 0; j < VlenBytes; j++) begin
      value[8*j+:8] = u_mem.store.read_byte(physical(DumpBase + 64'(number * VlenBytes + j), 1'b0));
    end
    return value;
  endfunction

  // Compare one report with what Spike did for the same instruction
  function automatic void check_report(sw_trace trace, tb_retired_t record);
    string where;
    where = $sformatf("step %0d (%s)", record.index, record.entry.text);
    if (record.report.status != RPT_DONE) begin
      mismatch($sformatf(
               "%s: status %0d cause %0d tval %h, Spike completed it",
               where,
               record.report.status,
               record.report.cause,
               record.report.tval
               ));
      return;
    end
    if (record.index < 0 || record.index >= trace.steps.size()) return;
    if (trace.steps[record.index].scalar_kind == ScalarNone) return;
    if (!record.report.result_valid || record.report.result != trace.steps[record.index].scalar)
    begin
      mismatch($sformatf(
               "%s: result %h (valid %0d), Spike %h",
               where,
               record.report.result,
               record.report.result_valid,
               trace.steps[record.index].scalar
               ));
    end
  endfunction

  initial begin
    string path;
    sw_trace trace;
    tb_program_t stream;
    int unsigned waited;
    int unsigned reported;
    bit ok;

    trace = new();
    if (!$value$plusargs("trace=%s", path) || !trace.read(path)) begin
      $display("tb_sw_replay: cannot read the trace given by +trace=");
      $display("0 passed, 1 failed");
      $finish;
    end
    $display("tb_sw_replay: %s, %0d vector instructions", path, trace.steps.size());

    // Place the program image behind the TLB mapping
    u_core.set_seed(64'd11);
    u_mem.set_seed(64'd12);
    u_tlb.set_seed(64'd13);
    u_mem.set_reorder(1'b1);
    foreach (trace.image[address]) begin
      u_mem.store.write_byte(physical(address, 1'b0), trace.image[address]);
    end

    // Build the stream, then store every register to the dump area
    foreach (trace.steps[index]) begin
      tb_insn_t entry;
      entry.insn = trace.steps[index].insn;
      entry.rs1  = trace.steps[index].rs1;
      entry.rs2  = trace.steps[index].rs2;
      entry.frs1 = trace.steps[index].frs1;
      entry.text = $sformatf("%08h", trace.steps[index].insn);
      stream.push_back(entry);
    end
    for (int group = 0; group < DumpGroups; group++) begin
      stream.push_back(vsr(8, group * 8, DumpBase + group * 8 * VlenBytes));
    end

    // Reset, then issue the whole stream
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.load(stream);
    waited   = 0;
    reported = 0;
    while (!u_core.finished() && waited < RunCycles) begin
      @(negedge clk);
      waited++;
      while (u_core.retired.size() > 0) begin
        check_report(trace, u_core.retired.pop_front());
        reported++;
      end
      if (waited % ProgressCycles == 0) begin
        $display("tb_sw_replay: cycle %0d, %0d of %0d reported", waited, reported, stream.size());
      end
    end
    while (u_core.retired.size() > 0) begin
      check_report(trace, u_core.retired.pop_front());
      reported++;
    end
    if (!u_core.finished()) begin
      mismatch(
          $sformatf(
          "hang: %0d of %0d instructions reported after %0d cycles", reported, stream.size(), waited
          ));
      if (reported < stream.size()) begin
        mismatch($sformatf("first unreported: step %0d (%s)", reported, stream[reported].text));
      end
    end else begin
      $display("tb_sw_replay: %0d instructions reported in %0d cycles", reported, waited);
    end

    // Drain, then compare registers and stored bytes
    drain_req = 1'b1;
    waited = 0;
    while (!drain_ack && waited < DrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!drain_ack) mismatch("drain never acknowledged");
    u_mem.wait_idle(100, ok);
    if (!ok) mismatch("AXI transactions outstanding after the drain acknowledge");
    drain_req = 1'b0;
    for (int number = 0; number < 32; number++) begin
      if (dumped_vreg(number) != trace.final_vreg[number]) begin
        mismatch($sformatf(
                 "final v%0d is %h, Spike %h", number, dumped_vreg(number), trace.final_vreg[number]
                 ));
      end
    end
    foreach (trace.stored[address]) begin
      byte unsigned value;
      value = u_mem.store.read_byte(physical(address, 1'b1));
      if (value != trace.stored[address]) begin
        mismatch($sformatf("memory %h is %02h, Spike %02h", address, value, trace.stored[address]));
      end
    end
    if (store_count != 0) mismatch($sformatf("store count %0d when idle", store_count));
    if (err_irq) mismatch("error interrupt raised");

    $display("tb_sw_replay: %0d mismatches", mismatches);
    if (mismatches == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule

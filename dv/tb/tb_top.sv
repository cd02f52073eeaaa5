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
  localparam int unsigned MaxElementFields = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Give the watchdogs room for the slowest legal access, an ordered one of 512 element fields,
  // because it sends each element only after the previous response and reports after the last
  function automatic longint unsigned wait_limit(int unsigned base_cycles);
    return longint'(base_cycles) + longint'(MaxElementFields) * 2 * (longint'(u_mem.latency_max) + 8);
  endfunction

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

  // Memory-order invariant and per-instruction flags
  spw_order_monitor u_order (
      .clk_i(clk),
      .rst_ni(rst_n),
      .issue_valid_i(issue_valid),
      .issue_ready_i(issue_ready),
      .issue_i(issue),
      .report_valid_i(report_valid),
      .report_ready_i(report_ready),
      .report_i(report),
      .flush_i(flush),
      .axi_req_i(axi_req),
      .axi_resp_i(axi_resp)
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

    virtual function logic [1:0] error_resp(longint unsigned paddr);
      return dut_store.block_resp(paddr);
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
  bit show_illegal = 1'b0;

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
    bit own_flags;
    logic [4:0] accrued;
    observed = record.report;

    // Step the model from clear flags, so that its flags are this instruction's alone. CSR
    // instructions are left out, because they read and write the accrued flags.
    own_flags = record.entry.insn[6:0] != OpcodeSystem;
    accrued = model.fflags;
    if (own_flags) model.fflags = '0;
    expected = model.step(record.entry.insn, record.entry.rs1, record.entry.rs2, record.entry.frs1,
                          observed.tag);
    checked_reports++;
    where = $sformatf("tag %0d '%s' (%08h)", observed.tag, record.entry.text, record.entry.insn);

    // Compare them with the flags of the instruction's completion, whenever it comes
    if (own_flags) begin
      u_order.expect_flags(observed.tag, model.fflags,
                           observed.status == RPT_DONE && expected.status == STATUS_DONE, where);
      model.fflags = model.fflags | accrued;
    end

    // Name what the model finds illegal, to check that a directed stream is what it means to be
    if (show_illegal && expected.status == STATUS_ILLEGAL) $display("  ILLEGAL %s", where);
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
      if (spike_check_enable && record.index >= 0) check_spike_result(record);
      note_retired(record);
    end
  end

  // Divergence locator
  localparam longint unsigned LocateBase = 64'h0000_0000_4000_0000;
  localparam int unsigned SettleCycles = 100;
  localparam int unsigned HistoryDepth = 10;
  bit locate_mode = 1'b0;
  bit defined_reg[32];
  string history[$];
  tb_retired_t last_retired;
  bit last_retired_valid = 1'b0;

  function automatic void forget_registers();
    foreach (defined_reg[r]) defined_reg[r] = 1'b0;
  endfunction

  function automatic int unsigned model_sew();
    return model.vtype[63] ? 8 : 8 << model.vtype[5:3];
  endfunction

  // Track what the locator needs from each retired instruction
  function automatic void note_retired(tb_retired_t record);
    logic [31:0] insn;
    insn = record.entry.insn;

    // Mark registers that a whole-register load has set in both the block and the model
    if (record.report.status == RPT_DONE && insn[6:0] == OpcodeLoadFp && insn[27:26] == 2'b00
        && insn[25] && insn[24:20] == 5'b01000) begin
      for (int r = 0; r <= int'(insn[31:29]); r++) defined_reg[(int'(insn[11:7]) + r) % 32] = 1'b1;
    end

    // Keep a short history of stream instructions with the shape they ran at
    if (record.index < 0) return;
    last_retired = record;
    last_retired_valid = 1'b1;
    history.push_back($sformatf(
                      "[%0d] %s (status %0d, e%0d vl %0d vstart %0d after it)",
                      record.index,
                      record.entry.text,
                      record.report.status,
                      model_sew(),
                      model.vl,
                      model.vstart
                      ));
    if (history.size() > HistoryDepth) void'(history.pop_front());
  endfunction

  // Wait until the core model has nothing in flight
  task automatic wait_core_quiet(output bit ok);
    longint unsigned start;
    start = cycle;
    ok = 1'b1;
    while (u_core.step_credit > 0 || !u_core.quiet()) begin
      @(negedge clk);
      if (cycle - start > wait_limit(HangCycles)) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  // Let every store finish through the drain handshake, then give the lanes time to write back
  task automatic settle(output bit ok);
    longint unsigned waited;
    waited = 0;
    drain_req = 1'b1;
    while (!drain_ack && waited < wait_limit(DrainCycles)) begin
      @(negedge clk);
      waited++;
    end
    ok = drain_ack;
    @(negedge clk);
    drain_req = 1'b0;
    repeat (SettleCycles) @(negedge clk);
  endtask

  // Print one register that differs, element by element at the model's SEW
  function automatic void print_register_diff(int reg_index, int unsigned sew);
    int unsigned bytes;
    int unsigned count;
    string elements;
    bytes = sew / 8;
    count = 0;
    elements = "";
    for (int element = 0; element < VLENB / int'(bytes); element++) begin
      bit differs;
      string seen;
      string want;
      differs = 1'b0;
      seen = "";
      want = "";
      for (int k = int'(bytes) - 1; k >= 0; k--) begin
        byte unsigned value;
        value = dut_byte_at(LocateBase + reg_index * VLENB + element * bytes + k);
        if (value != model.vreg[reg_index][element*bytes+k]) differs = 1'b1;
        seen = {seen, $sformatf("%02h", value)};
        want = {want, $sformatf("%02h", model.vreg[reg_index][element*bytes+k])};
      end
      if (!differs) continue;
      if (count == 0) begin
        $display("LOCATE   v%0d element %0d (e%0d, bytes %0d to %0d): observed %s, expected %s",
                 reg_index, element, sew, element * bytes, element * bytes + bytes - 1, seen,
                 want);
      end
      count++;
      if (count <= 16) elements = {elements, $sformatf(" %0d", element)};
    end
    $display("LOCATE   v%0d: %0d elements differ:%s%s", reg_index, count, elements,
             (count > 16) ? " ..." : "");
  endfunction

  // Compare memory and, through a dump of every register, the register file with the model
  task automatic locate_compare(int unsigned step, output bit same);
    string lines[$];
    int unsigned bad_memory;
    int unsigned bad_registers;
    bit ok;
    bad_registers = 0;
    bad_memory = u_mem.store.diff(model_mem, lines, 8);

    // Dump the registers only at vstart 0, so a pending resume is not disturbed
    if (model.vstart == 0) begin
      bit serial;

      // Keep the dump bursts out of the ordered-request count
      serial = u_mem.serial_check;
      u_mem.set_serial_check(1'b0);
      for (int group = 0; group < 4; group++) begin
        u_core.injected.push_back(vsr(8, group * 8, LocateBase + group * 8 * VLENB));
      end
      wait_core_quiet(ok);
      if (ok) settle(ok);
      u_mem.set_serial_check(serial);
      if (!ok) begin
        mismatch($sformatf("locator: register dump after step %0d did not finish", step));
        same = 1'b0;
        return;
      end
      for (int r = 0; r < 32; r++) begin
        if (!defined_reg[r]) continue;
        for (int j = 0; j < VLENB; j++) begin
          if (dut_byte_at(LocateBase + r * VLENB + j) != model.vreg[r][j]) begin
            bad_registers++;
            break;
          end
        end
      end
    end
    same = bad_memory == 0 && bad_registers == 0;
    if (!same) print_divergence(step, bad_registers, bad_memory, lines);

    // Registers are compared above, so the dump area leaves the memory comparison
    for (int i = 0; i < 32 * VLENB; i++) begin
      longint unsigned paddr;
      void'(u_tlb.map.translate(LocateBase + i, 1'b0, paddr));
      model_mem.write_byte(paddr, u_mem.store.read_byte(paddr));
    end
  endtask

  // Report the first divergence with the instructions that led to it
  function automatic void print_divergence(int unsigned step, int unsigned bad_registers,
                                           int unsigned bad_memory, string lines[$]);
    if (last_retired_valid) begin
      $display("LOCATE first difference after step %0d, stream[%0d] '%s'", step,
               last_retired.index, last_retired.entry.text);
      $display("LOCATE   insn %08h rs1 %h rs2 %h frs1 %h, model e%0d vl %0d vtype %h",
               last_retired.entry.insn, last_retired.entry.rs1, last_retired.entry.rs2,
               last_retired.entry.frs1, model_sew(), model.vl, model.vtype);
    end else begin
      $display("LOCATE first difference before any stream instruction retired");
    end
    for (int r = 0; r < 32; r++) begin
      bit differs;
      if (!defined_reg[r] || model.vstart != 0) continue;
      differs = 1'b0;
      for (int j = 0; j < VLENB; j++) begin
        if (dut_byte_at(LocateBase + r * VLENB + j) != model.vreg[r][j]) differs = 1'b1;
      end
      if (differs) print_register_diff(r, model_sew());
    end
    foreach (lines[i]) $display("LOCATE   %s", lines[i]);
    if (bad_memory > 8) $display("LOCATE   %0d memory bytes differ in all", bad_memory);
    $display("LOCATE history, oldest first:");
    foreach (history[i]) $display("LOCATE   %s", history[i]);
    mismatch($sformatf("locator: %0d registers and %0d memory bytes differ after step %0d",
                       bad_registers, bad_memory, step));
  endfunction

  // Run the loaded stream one instruction at a time, comparing after each
  task automatic locate_program(int unsigned size);
    bit ok;
    bit same;
    int unsigned step;
    tb_program_t nothing;
    step = 0;
    same = 1'b0;
    u_core.set_single_step(1'b1);
    forever begin
      wait_core_quiet(ok);
      if (!ok) begin
        mismatch($sformatf("hang: step %0d did not finish in %0d cycles, %0d of %0d issued", step,
                           wait_limit(HangCycles), u_core.pc, size));
        same = 1'b0;
        break;
      end
      settle(ok);
      if (!ok) begin
        mismatch($sformatf("drain never acknowledged after step %0d", step));
        same = 1'b0;
        break;
      end
      locate_compare(step, same);
      if (!same) begin
        u_core.load(nothing);
        break;
      end
      if (u_core.pc >= u_core.stream.size()) break;
      u_core.grant_step();
      step++;
    end
    u_core.set_single_step(1'b0);
    if (same) $display("LOCATE no difference in %0d steps", step);
  endtask

  // With +keep=FILE, run only the stream positions listed in it (numbers or ranges a-b), and
  // with +list_stream, print every instruction of the program
  function automatic tb_program_t shaped(tb_program_t stream);
    tb_program_t result;
    string path;
    int file;
    bit keep[int];
    if ($test$plusargs("list_stream")) begin
      foreach (stream[i]) begin
        $display("STREAM %0d %08h %h %h %h %s", i, stream[i].insn, stream[i].rs1, stream[i].rs2,
                 stream[i].frs1, stream[i].text);
      end
    end
    if (!$value$plusargs("keep=%s", path)) return stream;
    file = $fopen(path, "r");
    if (file == 0) begin
      mismatch($sformatf("cannot open %s", path));
      return stream;
    end
    while (!$feof(file)) begin
      string line;
      int dash;
      int first;
      int last;
      void'($fgets(line, file));
      if (line.len() == 0 || line[0] < "0" || line[0] > "9") continue;
      dash = -1;
      for (int c = 0; c < line.len(); c++) if (line[c] == "-") dash = c;
      first = line.atoi();
      last = (dash > 0) ? line.substr(dash + 1, line.len() - 1).atoi() : first;
      for (int i = first; i <= last; i++) keep[i] = 1'b1;
    end
    $fclose(file);
    foreach (stream[i]) if (keep.exists(i)) result.push_back(stream[i]);
    $display("  kept %0d of %0d instructions from %s", result.size(), stream.size(), path);
    return result;
  endfunction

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
  longint unsigned fpu_uop_first = 0;
  longint unsigned ar_first = 0;
  longint unsigned w_last = 0;
  longint unsigned r_bytes = 0;
  longint unsigned w_bytes = 0;

  // Chaining probes on one register word
  int unsigned chain_word = 0;
  longint unsigned chain_grant_first = 0;
  longint unsigned chain_write_first = 0;
  longint unsigned chain_read_first = 0;
  longint unsigned chain_write_last = 0;
  string chain_read_port = "";
  bit chain_watch_store = 1'b0;
  bit chain_watch_cross = 1'b0;
  longint unsigned chain_store_lane_read = 0;
  int unsigned chain_grants[NUM_LANES];
  int unsigned chain_writes[NUM_LANES];
  logic [NUM_LANES-1:0] chain_grant;
  logic [NUM_LANES-1:0] chain_bank_write;

  // The writeback grant of a bank write of the word, and the bank write itself
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_chain_probe
    assign chain_grant[lane] =
        u_vpu.g_lane[lane].u_lane.u_writeback.bank_write[word_bank(word_idx_t'(chain_word))]
        && u_vpu.g_lane[lane].u_lane.u_writeback.bank_row[word_bank(word_idx_t'(chain_word))]
        == word_row(word_idx_t'(chain_word));
    assign chain_bank_write[lane] =
        u_vpu.g_lane[lane].u_lane.u_vrf.wr_en_i[word_bank(word_idx_t'(chain_word))]
        && u_vpu.g_lane[lane].u_lane.u_vrf.wr_row_i[word_bank(word_idx_t'(chain_word))]
        == word_row(word_idx_t'(chain_word));
  end

  function automatic bit uop_reads(uop_t uop, int unsigned word);
    return (uop.rd_vs2 && int'(uop.vs2_word) == word)
        || (uop.rd_vs1 && !uop.scalar_op && int'(uop.vs1_word) == word)
        || (uop.rd_vd && int'(uop.vd_word) == word);
  endfunction

  function automatic void clear_probes();
    fma_uop_cycles = 0;
    fma_first_cycle = 0;
    fma_last_cycle = 0;
    fpu_uop_first = 0;
    chain_grant_first = 0;
    chain_write_first = 0;
    chain_read_first = 0;
    chain_write_last = 0;
    chain_read_port = "";
    chain_store_lane_read = 0;
    foreach (chain_grants[lane]) chain_grants[lane] = 0;
    foreach (chain_writes[lane]) chain_writes[lane] = 0;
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
      if (u_vpu.fpu_uop_valid && fpu_uop_first == 0) fpu_uop_first = cycle;

      // Count grants and writes of the chained word up to its first reader, the reader's own cycle
      // included
      if (chain_read_first == 0) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (chain_grant[lane]) begin
            chain_grants[lane]++;
            if (chain_grant_first == 0) chain_grant_first = cycle;
          end
          if (chain_bank_write[lane]) begin
            chain_writes[lane]++;
            if (chain_write_first == 0) chain_write_first = cycle;
            chain_write_last = cycle;
          end
        end
        if (u_vpu.fma_uop_valid && uop_reads(u_vpu.fma_uop, chain_word)) chain_read_port = "an FMA";
        if (u_vpu.fpu_uop_valid && uop_reads(u_vpu.fpu_uop, chain_word)) chain_read_port = "an FPU";
        if (u_vpu.int_uop_valid && uop_reads(u_vpu.int_uop, chain_word)) chain_read_port = "an INT";

        // Store data requests and cross-lane bank reads count only where a test asks for them,
        // because the register dump of every test reads each word through the LSU
        if (chain_watch_store && u_vpu.lsu_rd_valid && u_vpu.lsu_rd.kind == LSU_RD_DATA
            && int'(u_vpu.lsu_rd.word) == chain_word) begin
          chain_read_port = "an LSU store-data";
        end
        if (chain_watch_cross && u_vpu.lane_xln_rd_valid
            && int'(u_vpu.lane_xln_rd.word) == chain_word) begin
          chain_read_port = "a permute lane-read";
        end
        if (chain_read_port != "") chain_read_first = cycle;
      end

      // Note the lane read that follows the LSU request
      if (chain_watch_store && chain_store_lane_read == 0 && u_vpu.lane_lsu_rd_valid
          && int'(u_vpu.lane_lsu_rd.word) == chain_word) begin
        chain_store_lane_read = cycle;
      end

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

  // Checkpoint compared last, and the issue count at that point
  int unsigned compared_dump = 0;
  longint unsigned issued_at_compare = 0;
  string no_dump_reason = "";

  // Let a test end without a compared checkpoint, saying why
  function automatic void skip_final_dump(string reason);
    no_dump_reason = reason;
    $display("  no final register dump: %s", reason);
  endfunction

  // Compare the last checkpoint with the model's registers
  function automatic void compare_registers();
    longint unsigned base;
    int unsigned bad;

    // An earlier phase without a checkpoint leaves the check to the end of the test
    if (dump_count == 0) return;
    compared_dump = dump_count;
    issued_at_compare = u_core.issued_count;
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

  // Fail a test whose registers were not compared after its last instruction
  function automatic void check_final_dump();
    if (no_dump_reason != "") return;
    if (compared_dump == 0) begin
      mismatch("no register dump was compared, and the test gives no reason");
    end else if (compared_dump != dump_count) begin
      mismatch($sformatf("register dump %0d, the last, was never compared", dump_count - 1));
    end else if (u_core.issued_count != issued_at_compare) begin
      mismatch($sformatf("%0d instructions issued after the last register comparison",
                         u_core.issued_count - issued_at_compare));
    end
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
    stream = traced(shaped(stream));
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
  assert property (@(posedge clk) disable iff (!rst_n) drain_req && drain_ack |-> store_count == 0)
  else $error("drain acknowledged with store count %0d", store_count);

  // The acknowledge is high in a cycle only if the request is high in that cycle and in the one
  // before (doc/interface.rst, Drain and store count). The cycle before may be a reset cycle.
  logic drain_req_q = 1'b0;
  always @(posedge clk) drain_req_q <= drain_req;
  assert property (@(posedge clk) disable iff (!rst_n) drain_ack |-> drain_req && drain_req_q)
  else $error("drain acknowledge high without the request in this cycle and the one before");

  task automatic drain();
    longint unsigned waited;
    bit ok;
    drain_req = 1'b1;
    waited = 0;
    while (!drain_ack && waited < wait_limit(DrainCycles)) begin
      @(negedge clk);
      waited++;
    end
    if (!drain_ack) mismatch("drain never acknowledged");

    // Check the counts in the cycle of the acknowledge, which covers every older instruction
    if (drain_ack && (store_count != 0 || u_mem.outstanding_reads != 0
                      || u_mem.outstanding_writes != 0)) begin
      mismatch($sformatf("drain acknowledged with store count %0d, %0d reads and %0d writes outstanding",
                         store_count, u_mem.outstanding_reads, u_mem.outstanding_writes));
    end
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
    compared_dump = 0;
    no_dump_reason = "";
    forget_registers();
    locate_mode = $test$plusargs("locate");
    show_illegal = $test$plusargs("show_illegal");
    if (locate_mode) $display("  locator on: one instruction at a time, compared after each");
    apply_reset();
    repeat (2) @(negedge clk);
  endtask

  // Drain once more at the end, then every count must be back at zero and every flag set met
  task automatic final_checks();
    bit ok;
    int unsigned waited;
    wait_core_quiet(ok);
    if (!ok) mismatch("core model still busy at the end of the test");
    drain();
    if (store_count != 0 || u_mem.outstanding_reads != 0 || u_mem.outstanding_writes != 0
        || !u_mem.idle()) begin
      mismatch($sformatf("at the end: store count %0d, %0d reads and %0d writes outstanding",
                         store_count, u_mem.outstanding_reads, u_mem.outstanding_writes));
    end
    waited = 0;
    while (u_order.unmatched_flags() != 0 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (u_order.unmatched_flags() != 0) begin
      mismatch($sformatf("%0d instructions with FP flags expected never completed",
                         u_order.unmatched_flags()));
      u_order.print_unmatched(5);
    end
    $display("  %s", u_order.summary());
  endtask

  task automatic end_test();
    if (mismatches == 0) final_checks();
    if (u_order.flag_errors != 0) begin
      mismatch($sformatf("%0d instructions completed with other FP flags than the model's",
                         u_order.flag_errors));
    end
    $display(
        "  %0d reports checked, %0d issued, %0d traps, %0d discarded, %0d AXI reads, %0d writes",
        checked_reports, u_core.issued_count, u_core.trap_count, u_core.discard_count,
        u_mem.read_count, u_mem.write_count);
    check_final_dump();
    if (u_core.protocol_errors != 0) mismatch("report protocol errors in the core model");
    if (u_order.awaiting_reports() != 0) begin
      mismatch($sformatf("%0d accepted instructions were never reported",
                         u_order.awaiting_reports()));
      u_order.print_awaiting(5);
    end
    if (u_mem.serial_count != 0) begin
      mismatch($sformatf("%0d requests of an ordered access sent before the previous response",
                         u_mem.serial_count));
    end
    if (u_mem.overlap_count != 0) begin
      mismatch($sformatf("%0d write bytes sent while an overlapping write was outstanding",
                         u_mem.overlap_count));
    end
    if (mismatches == 0 && checked_reports > 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      if (checked_reports == 0) $display("  no report was checked");
      $display("TEST FAILED %s: %0d mismatches", test_name, mismatches);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Test groups, offered the test name in this order until one runs it
  typedef enum int {
    GroupTiming,
    GroupBf16,
    GroupZvbb,
    GroupCrypto,
    GroupNamed,
    GroupClass,
    GroupElem,
    GroupStress,
    GroupRobust,
    GroupFix,
    GroupCount
  } test_group_e;

  int group_turn = -1;
  bit group_found = 1'b0;
  string group_randstate = "";

  // Every group runs in an initial block of its own, so Verilator inlines its tests into a
  // coroutine of their own and the C++ of the tests is split over several files. The random state
  // moves with the turn, so $urandom and new objects draw as they did in one process.
  task automatic take_turn(test_group_e group);
    wait (group_turn == int'(group));
    process::self().set_randstate(group_randstate);
  endtask

  function automatic void pass_turn(bit found);
    group_randstate = process::self().get_randstate();
    group_found = found;
    group_turn = found ? int'(GroupCount) : group_turn + 1;
  endfunction

  `include "spw_top_tests.svh"
  initial begin
    bit found;
    take_turn(GroupNamed);
    run_named_test(test_name, found);
    pass_turn(found);
  end

  `include "spw_class_tests.svh"
  initial begin
    bit found;
    take_turn(GroupClass);
    run_class_test(test_name, found);
    pass_turn(found);
  end

  `include "spw_elem_tests.svh"
  initial begin
    bit found;
    take_turn(GroupElem);
    run_elem_test(test_name, found);
    pass_turn(found);
  end

  `include "spw_stress_tests.svh"
  initial begin
    bit found;
    take_turn(GroupStress);
    run_stress_test(test_name, found);
    pass_turn(found);
  end

  `include "spw_robust_tests.svh"
  initial begin
    bit found;
    take_turn(GroupRobust);
    run_robust_test(test_name, found);
    pass_turn(found);
  end

  `include "spw_fix_tests.svh"
  initial begin
    bit found;
    take_turn(GroupFix);
    run_fix_test(test_name, found);
    pass_turn(found);
  end

  // BF16 tests
  `include "spw_bf16_tests.svh"
  initial begin
    bit found;
    take_turn(GroupBf16);
    run_bf16_test(test_name, found);
    pass_turn(found);
  end

  // Zvbb and Zvbc tests
  `include "spw_zvbb_tests.svh"
  initial begin
    bit found;
    take_turn(GroupZvbb);
    run_zvbb_test(test_name, found);
    pass_turn(found);
  end

  // Issue-ready, dispatch-stage and chaining tests
  `include "spw_timing_tests.svh"
  initial begin
    bit found;
    take_turn(GroupTiming);
    found = is_timing_test(test_name);
    if (found) run_timing_test(test_name);
    pass_turn(found);
  end

  // Vector crypto tests
  `include "spw_crypto_tests.svh"
  initial begin
    bit found;
    take_turn(GroupCrypto);
    run_crypto_test(test_name, found);
    pass_turn(found);
  end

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

    // Offer the test to the groups and take the random state back
    group_randstate = process::self().get_randstate();
    group_turn = 0;
    wait (group_turn == int'(GroupCount));
    process::self().set_randstate(group_randstate);
    if (!group_found) begin
      $display("unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
    end_test();
  end

endmodule

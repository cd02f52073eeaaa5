// Top-level tests, included in tb_top

  tb_stream_gen gen;

  // Random stream with a checkpoint every dump_every instructions
  function automatic void add_random(ref tb_program_t stream, input int unsigned count,
                                     input int unsigned int_pct, input int unsigned fp_pct,
                                     input int unsigned mem_pct, input int unsigned dump_every = 0);
    int unsigned chunk;
    chunk = (dump_every == 0) ? count : dump_every;
    for (int done = 0; done < count; done += chunk) begin
      gen.add_random(stream, (count - done < chunk) ? count - done : chunk, int_pct, fp_pct, mem_pct);
      if (dump_every != 0) add_dump(stream);
    end
  endfunction

  // Fill a page with FP values of one width, mostly interesting ones
  function automatic void preload_fp_page(longint unsigned base, int unsigned sew);
    for (int i = 0; i < 4096 / (sew / 8); i++) begin
      logic [63:0] value;
      value = gen.coin(50) ? gen.fp_special(sew) : gen.rnd64();
      for (int b = 0; b < sew / 8; b++) preload(base + i * (sew / 8) + b, value[b*8+:8]);
    end
  endfunction

  // Random faults and AXI errors on the data pages
  function automatic void add_random_faults(int unsigned pages, int unsigned error_blocks);
    for (int i = 0; i < pages; i++) begin
      u_tlb.set_fault((DataBase >> PAGE_BITS) + gen.rnd(DataPages), 1 + gen.rnd(2), gen.coin(30));
    end
    for (int i = 0; i < error_blocks; i++) begin
      longint unsigned paddr;
      void'(u_tlb.map.translate(DataBase + gen.rnd(DataPages * 4096), 1'b0, paddr));
      paddr = paddr & ~longint'(31);
      u_mem.add_error_range(paddr, paddr + 31, gen.coin(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
    end
  endfunction

  // Print a measurement against its target, and fail the test on a miss. A negative target
  // marks a figure that is only reported.
  function automatic void report_perf(string name, real value, real target, string unit,
                                      bit at_least = 1'b1);
    string verdict;
    string bound;
    bound = (target < 0.0) ? "none" : $sformatf("%s %0.1f", at_least ? ">=" : "<=", target);
    if (target < 0.0) verdict = "reported";
    else if (at_least ? value >= target : value <= target) verdict = "met";
    else verdict = "MISS";
    $display("PERF %s %0.1f %s target %s %s", name, value, unit, bound, verdict);
    if (verdict == "MISS") begin
      mismatch($sformatf("%s %0.1f %s misses its target %s", name, value, unit, bound));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  task automatic test_smoke();
    tb_program_t stream;
    $display("  vsetvli, vle32, vadd.vv, vse32 and vmv.x.s on a quiet environment");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vle(32, 8, DataBase));
    stream.push_back(vle(32, 9, DataBase + 64));
    stream.push_back(v_op("vadd.vv", 10, 8, 9));
    stream.push_back(vse(32, 10, DataBase + 256));
    stream.push_back(vmv_x_s(10));
    stream.push_back(v_op("vadd.vi", 11, 10, 5));
    stream.push_back(vmv_x_s(11));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_reset_first_cycle();
    tb_program_t stream;
    $display("  instruction presented in reset and in the first cycle after release, drain request rising with the release");
    if (early_reset_note != "") mismatch(early_reset_note);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(v_op("vadd.vx", 1, 2, 64'h1234));
    add_dump(stream);
    u_core.load(stream);
    u_core.set_issue_in_reset(1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    #1 check_outputs_in_reset("1 time unit after reset assertion, before a clock edge");
    repeat (4) @(negedge clk);
    check_outputs_in_reset("4 cycles into reset");
    rst_n = 1'b1;
    u_core.set_issue_in_reset(1'b0);
    // A drain request that rises with the release may not be acknowledged in its first cycle
    drain_req = 1'b1;
    #1 if (drain_ack) mismatch("drain acknowledged in the first cycle of a request that rose with the reset release");
    repeat (3) @(negedge clk);
    drain_req = 1'b0;
    wait_program(stream.size());
    drain();
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  task automatic test_reset_mid_traffic();
    tb_program_t first;
    tb_program_t second;
    $display("  random traffic with backpressure, reset in mid-stream, then a clean stream");
    setup_random_env();
    add_prologue(first);
    first.push_back(gen.set_vtype(40, 32, 1));
    add_random(first, 300, 40, 20, 40);
    u_core.load(first);
    repeat (400 + seed * 97 % 300) @(negedge clk);

    // Cut off a translation in flight as well, if one starts within 2,000 cycles
    for (int i = 0; i < 2000 && u_tlb.idle(); i++) @(negedge clk);
    $display("  reset at cycle %0d after %0d reports, translation in flight %0d", cycle,
             u_core.report_count, !u_tlb.idle());

    // Take whatever memory the interrupted stream left as the new starting point
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model.reset();
    model_mem.copy_from(u_mem.store);
    forget_registers();
    add_prologue(second);
    second.push_back(gen.set_vtype(16, 32, 0));
    add_random(second, 150, 40, 20, 40, 50);
    add_dump(second);
    second = shaped(second);
    u_core.load(second);
    u_core.set_issue_in_reset(1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.set_issue_in_reset(1'b0);
    wait_program(second.size());
    drain();
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  task automatic test_reset_mid_write();
    tb_program_t first;
    tb_program_t second;
    int unsigned waited;
    $display("  store-heavy random traffic under slow write responses, reset while the AXI model");
    $display("  holds a write without its response, then a clean stream presented from reset");
    setup_random_env();
    u_mem.set_latency(20, 80);
    add_prologue(first);
    first.push_back(gen.set_vtype(64, 32, 2));
    add_random(first, 300, 30, 0, 70);
    u_core.load(first);

    // Wait a random time, then until a write is outstanding
    repeat (300 + gen.rnd(1500)) @(negedge clk);
    waited = 0;
    while (u_mem.outstanding_writes == 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (u_mem.outstanding_writes == 0) begin
      mismatch($sformatf("no AXI write outstanding within %0d cycles, so reset cannot meet one",
                         waited));
    end
    $display("  reset at cycle %0d after %0d reports, %0d reads and %0d writes outstanding, %0d stores counted",
             cycle, u_core.report_count, u_mem.outstanding_reads, u_mem.outstanding_writes,
             store_count);

    // Assert reset between clock edges, because it is asynchronous
    repeat (1 + gen.rnd(8)) #1;
    rst_n = 1'b0;
    #1 check_outputs_in_reset("1 time unit after reset assertion with a write outstanding");
    repeat (1 + gen.rnd(4)) @(negedge clk);
    check_outputs_in_reset("in reset after a write was cut off");

    // Start the model from whatever the cut-off writes left in memory
    model.reset();
    model_mem.copy_from(u_mem.store);
    forget_registers();

    // Present a store among the first instructions, on a register written after reset
    second.push_back(gen.set_vtype(32, 32, 1));
    second.push_back(vid(8));
    second.push_back(vse(32, 8, DataBase + 3 * 4096 + 64));
    add_prologue(second);
    second.push_back(gen.set_vtype(64, 32, 2));
    second.push_back(vle(32, 8, DataBase + 3 * 4096));
    second.push_back(vse(32, 8, DataBase + 4 * 4096 + 32));
    add_random(second, 120, 30, 0, 70, 60);
    add_dump(second);
    second = shaped(second);
    u_core.load(second);
    u_core.set_issue_in_reset(1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    u_core.set_issue_in_reset(1'b0);
    wait_program(second.size());
    drain();
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  task automatic test_csr_forward();
    tb_program_t stream;
    $display("  forwarded CSR reads and writes, read-only CSRs, vstart before an instruction");
    add_prologue(stream);
    stream.push_back(csr_read(CsrVlenb));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(csr_read(CsrVtype));
    stream.push_back(gen.set_vtype(20, 16, 1));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(csr_read(CsrVtype));
    stream.push_back(csr_op("csrrw", CsrVxrm, 2));
    stream.push_back(csr_read(CsrVxrm));
    stream.push_back(csr_op("csrrwi", CsrVxsat, 1));
    stream.push_back(csr_read(CsrVcsr));
    stream.push_back(csr_op("csrrw", CsrVcsr, 64'h5));
    stream.push_back(csr_read(CsrVxrm));
    stream.push_back(csr_read(CsrVxsat));
    stream.push_back(csr_op("csrrsi", CsrVcsr, 2));
    stream.push_back(csr_op("csrrci", CsrVcsr, 1));
    stream.push_back(csr_op("csrrw", CsrFrm, 3));
    stream.push_back(csr_read(CsrFcsr));
    stream.push_back(csr_op("csrrw", CsrFcsr, 64'h85));
    stream.push_back(csr_read(CsrFrm));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(csr_op("csrrc", CsrFflags, 64'h1f));
    stream.push_back(csr_op("csrrwi", CsrVstart, 3));
    stream.push_back(csr_read(CsrVstart));
    stream.push_back(v_op("vadd.vi", 4, 6, 7));
    stream.push_back(csr_read(CsrVstart));
    stream.push_back(csr_write(CsrVl, 5));
    stream.push_back(csr_write(CsrVtype, 0));
    stream.push_back(csr_write(CsrVlenb, 0));
    stream.push_back(csr_op("csrrs", CsrVl, 64'h1));
    stream.push_back(csr_read(CsrErrAddr));
    stream.push_back(csr_read(CsrErrInfo));
    stream.push_back(csr_write(CsrErrAddr, 64'h40));
    stream.push_back(csr_op("csrrwi", CsrErrInfo, 1));
    stream.push_back(csr_op("csrrw", CsrVxrm, 64'hffff_ffff_ffff_ffff));
    stream.push_back(csr_read(CsrVxrm));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_vsetvl_forms();
    tb_program_t stream;
    int unsigned sews[4] = '{8, 16, 32, 64};
    $display("  vsetvli, vsetivli and vsetvl over AVL, SEW, LMUL and the x0 forms");
    add_prologue(stream);
    foreach (sews[s]) begin
      for (int lmul_log2 = -3; lmul_log2 <= 3; lmul_log2++) begin
        int unsigned vlmax;
        vlmax = gen.vlmax_of(sews[s], lmul_log2);
        stream.push_back(vsetvli(vlmax + 1, vtypei(sews[s], lmul_log2)));
        stream.push_back(vsetvli(0, vtypei(sews[s], lmul_log2, 1'b1, 1'b0)));
        stream.push_back(vsetvli(vlmax, vtypei(sews[s], lmul_log2, 1'b0, 1'b1), XRd, 0));
        stream.push_back(vsetvli(0, vtypei(sews[s], lmul_log2), 0, 0));
        stream.push_back(vsetivli(31, 10'(vtypei(sews[s], lmul_log2, 1'b1, 1'b1))));
        stream.push_back(csr_read(CsrVl));
        stream.push_back(v_op("vadd.vv", 8, 16, 24));
      end
    end

    // Reserved vtype values set vill, and vill makes the next instruction illegal
    stream.push_back(vsetvl(10, 64'h4));
    stream.push_back(csr_read(CsrVtype));
    stream.push_back(v_op("vadd.vv", 8, 16, 24));
    stream.push_back(vsetvl(10, 64'h100));
    stream.push_back(vsetvl(10, {1'b1, 63'h10}));
    stream.push_back(vsetvl(10, 64'h20));
    stream.push_back(vsetvli(10, 11'h400));
    stream.push_back(vsetvl(10, 64'h13));
    stream.push_back(vsetvli(0, vtypei(32, 0), 0, 0));
    stream.push_back(vsetvl(7, 64'h0d));
    stream.push_back(vsetvli(0, vtypei(8, 0), 0, 0));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(vsetvli(0, vtypei(64, 3), 0, 0));
    stream.push_back(csr_read(CsrVtype));
    stream.push_back(vsetvli(64'hffff_ffff_ffff_ffff, vtypei(16, 2)));
    stream.push_back(v_op("vsub.vx", 4, 8, 64'h77));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_illegal_encodings();
    tb_program_t stream;
    $display("  reserved encodings, group alignment, overlaps, v0 and rounding-mode rules");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(v_op("vadd.vv", 1, 2, 4));
    stream.push_back(v_op("vadd.vv", 2, 3, 4));
    stream.push_back(v_op("vadd.vv", 2, 4, 5));
    stream.push_back(v_op("vadd.vv", 0, 2, 4, 1'b1));
    stream.push_back(v_op("vmseq.vv", 0, 2, 4, 1'b1));
    stream.push_back(v_op("vwadd.vv", 4, 4, 8));
    stream.push_back(v_op("vwadd.vv", 4, 6, 8));
    stream.push_back(v_op("vwadd.vv", 4, 8, 6));
    stream.push_back(v_op("vwadd.wv", 4, 4, 6));
    stream.push_back(v_op("vnsrl.wv", 2, 2, 8));
    stream.push_back(v_op("vnsrl.wv", 3, 2, 8));
    stream.push_back(v_op("vnsrl.wv", 4, 2, 8));
    stream.push_back(v_op("vmadc.vv", 2, 2, 4));
    stream.push_back(v_op("vmadc.vv", 3, 2, 4));
    stream.push_back(v_op("vadc.vvm", 0, 2, 4));
    stream.push_back(vext("vzext.vf2", 2, 3));
    stream.push_back(vext("vzext.vf2", 2, 2));
    stream.push_back(vext("vsext.vf8", 2, 4));
    stream.push_back(raw(enc_opv(6'b010110, 1'b1, 2, 4, OpIvv, 6)));
    stream.push_back(raw(enc_opv(6'b001000, 1'b1, 2, 4, OpIvv, 6)));
    stream.push_back(raw(enc_opv(6'b011010, 1'b1, 2, 4, OpFvv, 6)));
    stream.push_back(raw(enc_opv(6'b010000, 1'b1, 2, 5'b00111, OpMvv, 10)));
    stream.push_back(vmv_nr(3, 4, 8));
    stream.push_back(raw(enc_opv(6'b100111, 1'b1, 8, 2, OpIvi, 4)));
    stream.push_back(vmv_nr(2, 3, 8));
    stream.push_back(vmv_nr(8, 8, 16));
    stream.push_back(vlre(3, 8, 4, DataBase));
    stream.push_back(vlre(2, 8, 3, DataBase));
    stream.push_back(raw(enc_mem(1'b0, 1, 2'b00, 1'b0, 5'b01000, 8, 4), DataBase));
    stream.push_back(raw(enc_mem(1'b0, 2, 2'b00, 1'b1, 5'b01011, 8, 4), DataBase));
    stream.push_back(raw(enc_mem(1'b0, 1, 2'b00, 1'b1, 5'b00000, 8, 4) | 32'h1000_0000,
                          DataBase));
    stream.push_back(vle(32, 3, DataBase));
    stream.push_back(vle(64, 2, DataBase));
    stream.push_back(vle(8, 3, DataBase));

    // FP rules: SEW 8, reserved rounding modes, instructions that do not round
    stream.push_back(gen.set_vtype(16, 8, 0));
    stream.push_back(v_op("vfadd.vv", 2, 4, 6));
    stream.push_back(vfclass(2, 4));
    stream.push_back(gen.set_vtype(16, 16, 0));
    stream.push_back(v_op("vfadd.vv", 2, 4, 6));
    stream.push_back(csr_op("csrrwi", CsrFrm, 5));
    stream.push_back(v_op("vfadd.vv", 2, 4, 6));
    stream.push_back(v_op("vfsgnj.vv", 2, 4, 6));
    stream.push_back(v_op("vfmin.vv", 2, 4, 6));
    stream.push_back(v_op("vmfeq.vv", 2, 4, 6));
    stream.push_back(v_op("vfmacc.vf", 2, 4, box16(16'h3c00)));
    stream.push_back(csr_op("csrrwi", CsrFrm, 7));
    stream.push_back(v_op("vfwadd.vv", 2, 4, 6));
    stream.push_back(csr_op("csrrwi", CsrFrm, 1));
    stream.push_back(gen.set_vtype(16, 64, 3));
    stream.push_back(v_op("vfwadd.vv", 0, 8, 16));
    stream.push_back(gen.set_vtype(16, 32, 3));
    stream.push_back(v_op("vfwadd.vv", 0, 8, 16));
    stream.push_back(v_op("vwadd.vv", 0, 8, 16));

    // Instructions that need vstart zero, and vill
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(csr_op("csrrwi", CsrVstart, 2));
    stream.push_back(v_op("vmadc.vv", 2, 4, 6));
    stream.push_back(csr_op("csrrwi", CsrVstart, 0));
    stream.push_back(vsetvl(10, 64'h7));
    stream.push_back(v_op("vadd.vv", 2, 4, 6));
    stream.push_back(vle(32, 2, DataBase));
    stream.push_back(vlre(1, 8, 2, DataBase));
    stream.push_back(vmv_nr(1, 2, 4));
    stream.push_back(vmv_x_s(4));
    stream.push_back(gen.set_vtype(16, 32, 0));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_scalar_moves();
    tb_program_t stream;
    $display("  scalar moves at vl=0, vstart past vl, NaN-boxing and whole-register moves");
    add_prologue(stream);
    for (int s = 0; s < 4; s++) begin
      int unsigned sew;
      sew = 8 << s;
      stream.push_back(gen.set_vtype(0, sew, 0));
      stream.push_back(vmv_x_s(5));
      stream.push_back(vmv_s_x(6, 64'hfedc_ba98_7654_3210));
      stream.push_back(vmv_nr(2, 8, 10));
      stream.push_back(gen.set_vtype(3, sew, 1));
      stream.push_back(vmv_s_x(6, 64'h8123_4567_89ab_cdef));
      stream.push_back(vmv_x_s(6));
      stream.push_back(csr_op("csrrwi", CsrVstart, 5));
      stream.push_back(vmv_s_x(7, 64'h55));
      stream.push_back(vmv_x_s(7));
      stream.push_back(csr_op("csrrwi", CsrVstart, 1));
      stream.push_back(vmv_s_x(9, 64'h66));
      stream.push_back(vmv_nr(4, 12, 16));
      stream.push_back(vmv_nr(1, 3, 5));
    end
    for (int s = 0; s < 3; s++) begin
      int unsigned sew;
      sew = 16 << s;
      stream.push_back(gen.set_vtype(4, sew, 0));
      stream.push_back(vfmv_s_f(20, 64'h1234_5678_9abc_def0));
      stream.push_back(vfmv_f_s(20));
      stream.push_back(vfmv_s_f(21, box32(32'h4049_0fdb)));
      stream.push_back(vfmv_f_s(21));
      stream.push_back(vfmv_s_f(22, box16(16'h7c01)));
      stream.push_back(vfmv_f_s(22));
      stream.push_back(gen.set_vtype(0, sew, 0));
      stream.push_back(vfmv_f_s(3));
      stream.push_back(vfmv_s_f(23, box16(16'h3c00)));
    end
    stream.push_back(gen.set_vtype(5, 32, 0));
    stream.push_back(vmv_nr(8, 16, 24));
    stream.push_back(vmv_nr(8, 24, 24));
    add_dump(stream);
    run_program(stream);
  endtask

  // Random streams of one class group
  task automatic test_random(string kind);
    tb_program_t stream;
    int unsigned count;
    count = 400;
    setup_random_env();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(17, 32, 0));
    case (kind)
      "int": begin
        $display("  random integer ALU stream with backpressure");
        add_random(stream, count, 85, 0, 15, 100);
      end
      "fp": begin
        $display("  random FP add, compare, sign, widening and FMA stream");
        for (int page = 0; page < 3; page++) preload_fp_page(DataBase + page * 4096, 16 << page);
        add_random(stream, count, 5, 80, 15, 100);
      end
      "mem": begin
        $display("  random loads and stores with faults, AXI errors and backpressure");
        add_random_faults(3, 2);
        add_random(stream, count, 20, 0, 80, 100);
      end
      default: begin
        $display("  random mixed stream of every executed class");
        for (int page = 0; page < 3; page++) preload_fp_page(DataBase + page * 4096, 16 << page);
        add_random_faults(2, 1);
        add_random(stream, count, 40, 30, 30, 100);
      end
    endcase
    add_dump(stream);
    run_program(stream);
  endtask

  // Precise traps at chosen elements, resumed from vstart
  task automatic test_mem_traps();
    tb_program_t stream;
    longint unsigned page_a;
    longint unsigned page_b;
    $display("  page and access faults at chosen elements, misaligned elements, masked-off faults");
    setup_random_env();
    page_a = DataBase + 2 * 4096;
    page_b = DataBase + 5 * 4096;
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(vle(32, 8, page_a - 4 * 37));
    stream.push_back(vse(32, 16, page_b - 4 * 91));
    stream.push_back(vle(32, 24, page_a + 4096 - 4 * 5));
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(vle(64, 0, page_b + 4096 - 8 * 60));
    stream.push_back(vle(32, 8, DataBase + 2));
    stream.push_back(vse(16, 8, DataBase + 1));
    stream.push_back(gen.set_vtype(16, 16, 0));
    stream.push_back(vle(16, 4, DataBase + 4096 * 7 - 16));
    stream.push_back(vlm(5, DataBase + 4096 * 8 - 4));
    stream.push_back(vsm(5, DataBase + 4096 * 9 - 2));
    stream.push_back(vlre(4, 32, 8, DataBase + 4096 * 10 - 256));
    stream.push_back(vsr(2, 8, DataBase + 4096 * 11 - 100));
    stream.push_back(v_op("vmseq.vi", 0, 12, 0));
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(vle(8, 20, DataBase + 4096 * 12 - 32, 1'b1));
    add_dump(stream);
    u_tlb.set_fault((page_a >> PAGE_BITS), 1);
    u_tlb.set_fault((page_b >> PAGE_BITS), 2, 1'b1);
    u_tlb.set_fault(((page_a + 4096) >> PAGE_BITS), 1);
    u_tlb.set_fault(((page_b + 4096) >> PAGE_BITS), 2);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 7), 1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 8), 1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 9), 2, 1'b1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 10), 1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 11), 1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 12), 1);
    run_program(stream);
  endtask

  // AXI errors: one erroring block per phase so the first error is well defined
  task automatic test_axi_errors();
    tb_program_t load_phase;
    tb_program_t store_phase;
    tb_program_t read_phase;
    longint unsigned block_a;
    longint unsigned block_b;
    $display("  SLVERR on a load, DECERR on a store, error record, overflow, set and clear without effect, clear");
    setup_random_env();
    void'(u_tlb.map.translate(DataBase + 3 * 4096 + 64, 1'b0, block_a));
    void'(u_tlb.map.translate(DataBase + 4 * 4096 + 96, 1'b0, block_b));
    u_mem.add_error_range(block_a, block_a + 31, AXI_RESP_SLVERR);
    add_prologue(load_phase);
    load_phase.push_back(gen.set_vtype(64, 32, 2));
    load_phase.push_back(vle(32, 8, DataBase + 3 * 4096));
    load_phase.push_back(v_op("vadd.vi", 16, 8, 1));
    load_phase.push_back(vle(32, 20, DataBase + 3 * 4096 + 1024));
    run_program(load_phase);
    if (!err_irq) mismatch("err_irq low after an SLVERR read");

    u_mem.clear_error_ranges();
    u_mem.add_error_range(block_b, block_b + 31, AXI_RESP_DECERR);
    store_phase.push_back(csr_read(CsrErrAddr));
    store_phase.push_back(csr_read(CsrErrInfo));
    store_phase.push_back(vse(32, 16, DataBase + 4 * 4096));
    run_program(store_phase);

    read_phase.push_back(csr_read(CsrErrAddr));
    read_phase.push_back(csr_read(CsrErrInfo));
    read_phase.push_back(csr_op("csrrsi", CsrErrInfo, 2));
    read_phase.push_back(csr_op("csrrci", CsrErrInfo, 3));
    read_phase.push_back(csr_read(CsrErrInfo));
    read_phase.push_back(csr_op("csrrwi", CsrErrInfo, 1));
    read_phase.push_back(csr_read(CsrErrInfo));
    read_phase.push_back(vse(32, 16, DataBase + 6 * 4096));
    add_dump(read_phase);
    run_program(read_phase);
  endtask

  // Drain handshake and store count under slow write responses
  bit drain_seen_busy;
  int unsigned store_count_max;

  always @(posedge clk) begin
    if (rst_n) begin
      if (store_count > store_count_max) store_count_max = store_count;
      if (drain_req && !drain_ack) drain_seen_busy = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) drain_req && drain_ack |->
                   u_mem.outstanding_reads == 0 && u_mem.outstanding_writes == 0)
  else $error("drain acknowledged with AXI transactions outstanding");

  task automatic test_drain();
    tb_program_t stream;
    $display("  drain request during store traffic, store count");
    setup_random_env();
    u_mem.set_latency(20, 60);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int i = 0; i < 12; i++) begin
      stream.push_back(vse(32, (i % 4) * 8, DataBase + i * 512));
      stream.push_back(vle(32, ((i + 1) % 4) * 8, DataBase + 8 * 4096 + i * 512));
    end
    add_dump(stream);
    store_count_max = 0;
    drain_seen_busy = 1'b0;
    fork
      run_program(stream);
      begin
        repeat (60) @(negedge clk);
        drain_req = 1'b1;
        repeat (200) @(negedge clk);
        drain_req = 1'b0;
      end
    join
    if (store_count_max == 0) mismatch("store count never rose during store traffic");
    if (!drain_seen_busy) mismatch("drain acknowledged at once during traffic");
    $display("  store count peaked at %0d", store_count_max);
  endtask

  // ---------------------------------------------------------------------------
  // Design-review findings
  // ---------------------------------------------------------------------------

  task automatic test_dr01();
    tb_program_t stream;
    $display("  reshuffle of v0 before vmv.x.s, masked load after a restore, stream ordering");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(v_op("vmseq.vx", 0, 8, 64'h3));
    stream.push_back(vsetivli(4, 10'(vtypei(64, 0))));
    stream.push_back(vmv_x_s(0));
    stream.push_back(vlre(1, 8, 0, InitBase));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vle(32, 4, DataBase, 1'b1));
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(v_op("vadd.vi", 8, 9, 1));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(v_op("vfmul.vv", 12, 8, 9));
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(v_op("vadd.vi", 8, 10, 2));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(v_op("vfmacc.vv", 13, 8, 12));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic add_sgemm(ref tb_program_t stream, input int unsigned iterations,
                           input bit widening, input bit single_b);
    longint unsigned b_base;
    b_base = DataBase;
    if (widening) stream.push_back(gen.set_vtype(32, 16, 0));
    else stream.push_back(gen.set_vtype(16, 32, 0));
    for (int i = 0; i < iterations; i++) begin
      int unsigned b_reg;
      b_reg = (single_b || i % 2 == 0) ? 8 : 9;
      stream.push_back(vle(widening ? 16 : 32, b_reg, b_base + (i % 64) * VLENB));
      for (int k = 0; k < 8; k++) begin
        if (widening) begin
          stream.push_back(v_op("vfwmacc.vf", 16 + 2 * k, b_reg, box16(gen.fp_special(16))));
        end else begin
          stream.push_back(v_op("vfmacc.vf", 16 + k, b_reg, box32(gen.fp_special(32))));
        end
      end
    end
  endtask

  task automatic test_dr02();
    tb_program_t stream;
    $display("  single-register SGEMM: the next B row must not reach an older reader");
    setup_random_env();
    preload_fp_page(DataBase, 32);
    add_prologue(stream);
    add_sgemm(stream, 24, 1'b0, 1'b1);
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr03();
    tb_program_t stream;
    $display("  LMUL=8 producer, LMUL=4 consumer of its upper half, narrowing of a wide producer");
    preload_fp_page(DataBase, 32);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(vle(32, 16, DataBase));
    stream.push_back(v_op("vfmacc.vv", 8, 16, 24));
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(v_op("vfadd.vv", 8, 8, 12));
    stream.push_back(gen.set_vtype(64, 32, 3));
    stream.push_back(v_op("vadd.vv", 16, 24, 0));
    stream.push_back(gen.set_vtype(64, 16, 2));
    stream.push_back(v_op("vnsrl.wi", 4, 16, 3));
    stream.push_back(v_op("vnsra.wv", 0, 24, 4));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr04();
    tb_program_t stream;
    $display("  mask built by sixteen micro-ops, then consumed by a masked op and mask logicals");
    preload_fp_page(DataBase, 32);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(vle(32, 8, DataBase));
    stream.push_back(v_op("vmflt.vf", 0, 8, box32(32'h3f80_0000)));
    stream.push_back(v_op("vadd.vv", 16, 16, 24, 1'b1));
    stream.push_back(v_op("vmand.mm", 1, 0, 0));
    stream.push_back(vsm(1, DataBase + 8192));
    stream.push_back(v_op("vmseq.vi", 2, 24, 5));
    stream.push_back(v_op("vmxor.mm", 3, 2, 0));
    stream.push_back(v_op("vmerge.vim", 24, 16, 1));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr05();
    tb_program_t stream;
    $display("  flags of an older long FMA must land before a later clear and read");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(v_mv("vfmv.v.f", 8, 64'h7fe0_0000_0000_0000));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(v_op("vfmacc.vv", 16, 8, 8));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(v_op("vfmacc.vv", 24, 8, 8));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(csr_read(CsrFcsr));
    stream.push_back(v_op("vfadd.vv", 0, 8, 8));
    stream.push_back(csr_op("csrrci", CsrFflags, 4));
    stream.push_back(csr_read(CsrFflags));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr06();
    tb_program_t stream;
    $display("  LMUL=8 loads over page boundaries with a slow TLB: writes before the report");
    u_tlb.set_latency(40);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(512, 8, 3));
    for (int i = 0; i < 6; i++) stream.push_back(vle(8, (i % 4) * 8, DataBase + i * 4096 - 200));
    stream.push_back(v_op("vadd.vv", 0, 8, 16));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr07();
    tb_program_t stream;
    $display("  flush in the trap report's cycle and stray flushes, CSR writes behind traps");
    setup_random_env();
    u_core.set_extra_flushes(1'b1, 5);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    for (int i = 0; i < 6; i++) begin
      stream.push_back(raw(enc_opv(6'b010110, 1'b1, 2, 4, OpIvv, 6)));
      stream.push_back(csr_op("csrrw", CsrVxrm, i % 4));
      stream.push_back(csr_op("csrrwi", CsrVxsat, i % 2));
      stream.push_back(v_op("vadd.vi", 2 + i, 8, i));
      stream.push_back(csr_read(CsrVxrm));
      stream.push_back(csr_read(CsrVcsr));
    end
    add_random(stream, 100, 60, 20, 20);
    add_dump(stream);
    run_program(stream);
    $display("  %0d extra flush pulses", u_core.extra_flush_count);
  endtask

  task automatic test_dr08();
    tb_program_t stream;
    longint unsigned page;
    $display("  whole-register load at vl=4 faulting at byte 300, resumed; moves at vl=0");
    page = DataBase + 6 * 4096;
    add_prologue(stream);
    stream.push_back(gen.set_vtype(4, 8, 0));
    stream.push_back(vlre(8, 8, 8, page - 300));
    stream.push_back(vsr(8, 8, DataBase + 8 * 4096));
    stream.push_back(gen.set_vtype(0, 32, 0));
    stream.push_back(vmv_nr(2, 2, 4));
    stream.push_back(vmv_x_s(8));
    stream.push_back(vfmv_f_s(9));
    add_dump(stream);
    u_tlb.set_fault(page >> PAGE_BITS, 1);
    run_program(stream);
  endtask

  task automatic test_mask_access_vstart();
    tb_program_t stream;
    $display("  vlm.v and vsm.v resumed past the first element group of SEW");
    add_prologue(stream);

    // Byte layout at e64 and e32, from unaligned bases
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(csr_write(CsrVstart, 5));
    stream.push_back(vlm(14, DataBase + 4096 + 12'h9ab));
    stream.push_back(csr_write(CsrVstart, 5));
    stream.push_back(vsm(6, DataBase + 2 * 4096 + 3));
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(csr_write(CsrVstart, 13));
    stream.push_back(vlm(22, DataBase + 3 * 4096 + 1));

    // Mask layout at e16, with every boundary on a multiple of four bytes
    stream.push_back(gen.set_vtype(256, 16, 3));
    stream.push_back(csr_write(CsrVstart, 20));
    stream.push_back(vlm(9, DataBase + 4 * 4096 + 12'h100));
    stream.push_back(csr_write(CsrVstart, 36));
    stream.push_back(vsm(9, DataBase + 5 * 4096 + 12'h200));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_dr13();
    tb_program_t stream;
    int unsigned accepted;
    $display("  issue with reports held back: at most 32 unreported, then steady issue");
    add_prologue(stream);
    run_program(stream);
    stream.delete();
    stream.push_back(gen.set_vtype(16, 32, 0));
    for (int i = 0; i < 200; i++) stream.push_back(v_op("vadd.vi", 1 + i % 31, 1 + (i + 7) % 31, i % 16));
    add_dump(stream);
    u_core.set_max_unreported(40);
    u_core.set_report_stalls(100);
    u_core.load(stream);
    repeat (100) @(negedge clk);
    accepted = u_core.issued_count - u_core.report_count;
    $display("  %0d instructions accepted while reports were held back", accepted);
    if (accepted > 32) mismatch($sformatf("%0d instructions in flight, the limit is 32", accepted));
    if (accepted < 32) $display("  note: fewer than 32 accepted");
    u_core.set_report_stalls(0);
    wait_program(stream.size());
    drain();
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------

  task automatic test_widening_overlap();
    tb_program_t stream;
    $display("  widening destinations overlapping the highest source register, legal and not");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(v_op("vwadd.vv", 2, 3, 4));
    stream.push_back(v_op("vwadd.vv", 2, 2, 4));
    stream.push_back(v_op("vwaddu.vx", 6, 7, 64'h1234));
    stream.push_back(v_op("vfwadd.vv", 10, 11, 12));
    stream.push_back(v_op("vfwmacc.vv", 14, 15, 16));
    stream.push_back(v_op("vfwmul.vf", 18, 19, box16(16'h4000)));
    stream.push_back(gen.set_vtype(64, 16, 1));
    stream.push_back(v_op("vwsub.vv", 4, 6, 8));
    stream.push_back(v_op("vwsub.vv", 4, 4, 8));
    stream.push_back(v_op("vfwsub.vv", 8, 12, 10));
    stream.push_back(gen.set_vtype(8, 16, -1));
    stream.push_back(v_op("vwadd.vv", 2, 3, 4));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_fwmacc_subnormal();
    tb_program_t stream;
    longint unsigned base;
    $display("  vfwmacc with FP16 subnormal inputs into FP32 accumulators, all rounding modes");
    base = DataBase;
    for (int i = 0; i < 2048; i++) begin
      logic [15:0] value;
      value = gen.coin(70) ? {1'(gen.rnd(2)), 5'h00, 10'(gen.rnd(1024))} : 16'(gen.fp_special(16));
      preload(base + 2 * i, value[7:0]);
      preload(base + 2 * i + 1, value[15:8]);
    end
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 16, 0));
    for (int mode = 0; mode < 5; mode++) begin
      stream.push_back(csr_op("csrrwi", CsrFrm, mode));
      stream.push_back(vle(16, 8, base + mode * 128));
      stream.push_back(vle(16, 9, base + mode * 128 + 64));
      stream.push_back(v_op("vfwmacc.vf", 16, 8, box16({1'b0, 5'h00, 10'(gen.rnd(1024))})));
      stream.push_back(v_op("vfwmacc.vv", 18, 8, 9));
      stream.push_back(v_op("vfwnmsac.vv", 20, 9, 8, 1'b1));
      stream.push_back(v_op("vfwmul.vv", 22, 8, 9));
      stream.push_back(csr_read(CsrFflags));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Sequences cut from failing random streams, run with the seed of the stream so the
  // registers start from the same data
  // ---------------------------------------------------------------------------

  task automatic test_reduced(string name);
    tb_program_t stream;
    add_prologue(stream);
    case (name)
      "random_mem32_vmadc": begin
        $display("  vmadc.vv v24, v23, v24 at e32 m1 vl=16, from random_mem seed 32");
        stream.push_back(vsetvli(17, vtypei(32, 0)));
        stream.push_back(v_op("vmadc.vv", 24, 23, 24));
      end
      "random_mixed41_vfrsub": begin
        $display("  vfrsub.vf v7, v0, fa0, v0.t at e16 m1 vl=17, from random_mixed seed 41");
        stream.push_back(vsetvli(17, vtypei(16, 0)));
        stream.push_back(v_op("vfrsub.vf", 7, 0, 64'hffff_ffff_ffff_001d, 1'b1));
      end
      "random_mixed42_vfwadd": begin
        $display("  vfwadd.wv v16, v10, v11 at e32 m1 ta vl=11, from random_mixed seed 42");
        stream.push_back(vsetvli(11, vtypei(32, 0, 1'b1)));
        stream.push_back(v_op("vfwadd.wv", 16, 10, 11));
      end
      default: begin
        $display("  vnsrl.wv v16, v24, v0, v0.t at e16 m2 vl=7, from reset_mid_traffic seed 3");
        stream.push_back(vsetvli(7, vtypei(16, 1)));
        stream.push_back(v_op("vnsrl.wv", 16, 24, 0, 1'b1));
      end
    endcase
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // One register needed in two layouts by one instruction
  // ---------------------------------------------------------------------------

  task automatic test_layout(string name);
    tb_program_t stream;
    add_prologue(stream);
    case (name)
      "layout_vwadd_vv_tail": begin
        $display("  vwadd.vv v8, v9, v10 at e16 m1 vl=24, tail undisturbed, v9 written at e16");
        stream.push_back(gen.set_vtype(24, 16, 0));
        stream.push_back(v_op("vadd.vi", 9, 9, 1));
        stream.push_back(v_op("vwadd.vv", 8, 9, 10));
      end
      "layout_vnsrl_self": begin
        $display("  vnsrl.wi v8, v8, 0 at e16 vl=20 after v8 was written at e32");
        stream.push_back(gen.set_vtype(32, 32, 1));
        stream.push_back(v_op("vadd.vi", 8, 8, 1));
        stream.push_back(gen.set_vtype(20, 16, 0));
        stream.push_back(v_op("vnsrl.wi", 8, 8, 0));
      end
      "layout_vmseq_masked": begin
        $display("  masked vmseq.vv v8, v8, v9 at e32 vl=13 after v8 was written at e32");
        stream.push_back(gen.set_vtype(13, 32, 0));
        stream.push_back(v_op("vadd.vi", 8, 8, 1));
        stream.push_back(v_op("vmseq.vv", 8, 8, 9, 1'b1));
      end
      "layout_vmadc_overlap": begin
        $display("  vmadc.vv v24, v23, v24 at e32 vl=13 after v24 was written at e32");
        stream.push_back(gen.set_vtype(13, 32, 0));
        stream.push_back(v_op("vadd.vi", 24, 24, 1));
        stream.push_back(v_op("vmadc.vv", 24, 23, 24));
      end
      "layout_vwadd_wv": begin
        $display("  vwadd.wv v4, v4, v6 at e32 m2 vl=27 after v6 was written at e32");
        stream.push_back(gen.set_vtype(27, 32, 1));
        stream.push_back(v_op("vadd.vi", 6, 6, 1));
        stream.push_back(v_op("vwadd.wv", 4, 4, 6));
      end
      "layout_vnsra_wv": begin
        $display("  vnsra.wv v8, v18, v19 at e32 after v19 was written at e32");
        stream.push_back(gen.set_vtype(16, 32, 0));
        stream.push_back(v_op("vadd.vi", 19, 19, 1));
        stream.push_back(v_op("vnsra.wv", 8, 18, 19));
      end
      "layout_vfwmacc_overlap": begin
        $display("  vfwmacc.vv v14, v15, v16 at e16 after v15 was written at e16");
        stream.push_back(gen.set_vtype(32, 16, 0));
        stream.push_back(v_op("vadd.vi", 15, 15, 1));
        stream.push_back(v_op("vfwmacc.vv", 14, 15, 16));
      end
      "layout_vmerge_v0": begin
        $display("  vmerge.vvm v16, v20, v0, v0 at e8 with v0 written as a mask");
        stream.push_back(gen.set_vtype(64, 8, 0));
        stream.push_back(v_op("vmsltu.vx", 0, 4, 64'h80));
        stream.push_back(v_op("vmerge.vvm", 16, 20, 0));
      end
      "layout_vminu_v0": begin
        $display("  vminu.vx v26, v0, a0, v0.t at e16 with v0 written as a mask");
        stream.push_back(gen.set_vtype(32, 16, 0));
        stream.push_back(v_op("vmsltu.vx", 0, 4, 64'h8000));
        stream.push_back(v_op("vminu.vx", 26, 0, 64'h4000, 1'b1));
      end
      "layout_vfwsub_v0": begin
        $display("  vfwsub.wv v6, v0, v9, v0.t at e16 with v0 written as a mask");
        stream.push_back(gen.set_vtype(32, 16, 0));
        stream.push_back(v_op("vmsltu.vx", 0, 4, 64'h8000));
        stream.push_back(v_op("vfwsub.wv", 6, 0, 9, 1'b1));
      end
      default: begin
        $display("  vmv2r.v v4, v8 resumed at vstart 5, e32, v4 written at e32 and v8 at e8");
        stream.push_back(gen.set_vtype(16, 32, 0));
        stream.push_back(v_op("vadd.vi", 4, 4, 1));
        stream.push_back(csr_op("csrrwi", CsrVstart, 5));
        stream.push_back(vmv_nr(2, 4, 8));
      end
    endcase
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Performance measurements
  // ---------------------------------------------------------------------------

  task automatic run_init_only();
    tb_program_t stream;
    add_prologue(stream);
    run_program(stream, 1'b0);
  endtask

  task automatic test_perf_sgemm(int variant);
    tb_program_t stream;
    real busy;
    string name;
    real target;
    setup_perf_env();
    preload_fp_page(DataBase, variant == 1 ? 16 : 32);
    run_init_only();
    clear_probes();
    probe_enable = 1'b1;
    add_sgemm(stream, 256, variant == 1, variant == 2);
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    busy = (fma_last_cycle > fma_first_cycle)
        ? 100.0 * real'(fma_uop_cycles) / real'(fma_last_cycle - fma_first_cycle + 1) : 0.0;
    case (variant)
      1: begin
        name = "sgemm_vfwmacc_fma_busy";
        target = 85.0;
      end
      2: begin
        name = "sgemm_single_register_fma_busy";
        target = -1.0;
      end
      default: begin
        name = "sgemm_vfmacc_fma_busy";
        target = 90.0;
      end
    endcase
    $display("  %0d FMA micro-op cycles over %0d cycles", fma_uop_cycles,
             fma_last_cycle - fma_first_cycle + 1);
    report_perf(name, busy, target, "%");
  endtask

  // Print the chaining figure of the word under watch and fail on a miss. The figure counts from
  // the writeback grant of the word's first write, after which nothing can change or stop it. A
  // negative target only reports the figure.
  function automatic void report_chain(string name, real target = 2.0);
    $display("  word %0d first granted at cycle %0d, written to a bank at %0d, first read by %s micro-op at %0d",
             chain_word, chain_grant_first, chain_write_first, chain_read_port, chain_read_first);
    if (chain_read_first == 0) begin
      mismatch($sformatf("%s: no micro-op read word %0d", name, chain_word));
      return;
    end
    if (chain_grant_first == 0 || chain_write_first == 0) begin
      mismatch($sformatf("%s: word %0d was read before any lane wrote it", name, chain_word));
      return;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (chain_grants[lane] != 1 || chain_writes[lane] != 1) begin
        mismatch($sformatf("%s: lane %0d granted word %0d %0d times and wrote it %0d times before its first reader",
                           name, lane, chain_word, chain_grants[lane], chain_writes[lane]));
      end
    end
    if (chain_read_first <= chain_write_first) begin
      mismatch($sformatf("%s: word %0d was read in or before the cycle of its bank write", name,
                         chain_word));
    end
    report_perf(name, real'(longint'(chain_read_first) - longint'(chain_grant_first)), target,
                "cycles", 1'b0);
  endfunction

  task automatic test_perf_chain();
    setup_perf_env();
    preload_fp_page(DataBase, 32);
    run_init_only();
    run_chain_path("chain_vfmul_vfadd_lmul8", v_op("vfmul.vv", 8, 16, 24),
                   v_op("vfadd.vv", 0, 8, 16), 3, 16);
    if (chain_read_port != "an FPU") begin
      mismatch($sformatf("word 16 first read by %s micro-op", chain_read_port));
    end
  endtask

  // Run one producer and its consumer, watching the first word the consumer reads
  task automatic run_chain_path(string name, tb_insn_t producer, tb_insn_t consumer,
                                int consumer_lmul_log2, int unsigned word, real target = 2.0);
    tb_program_t stream;
    $display("  %s: %s, then %s at LMUL %0d, first reading word %0d", name, producer.text,
             consumer.text, 1 << consumer_lmul_log2, word);
    clear_probes();
    chain_word = word;
    probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(producer);
    if (consumer_lmul_log2 != 3) begin
      stream.push_back(gen.set_vtype(16 << consumer_lmul_log2, 32, consumer_lmul_log2));
    end
    stream.push_back(consumer);
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    report_chain(name, target);
  endtask

  // Bring v0, v8, v16 and v24 to the e32 layout, so that no reshuffle writes a watched word
  task automatic chain_warm_up();
    tb_program_t stream;
    setup_perf_env();
    preload_fp_page(DataBase, 32);
    run_init_only();
    $display("  bringing v0, v8, v16 and v24 to e32");
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vadd.vv", 0, 8, 16));
    stream.push_back(v_op("vadd.vv", 24, 24, 0));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_chain_paths();
    chain_warm_up();

    // Chain each lane write source into another stream
    run_chain_path("chain_fma_to_fpu", v_op("vfmul.vv", 8, 16, 24), v_op("vfadd.vv", 0, 8, 16),
                   3, 16);
    run_chain_path("chain_fp_add_to_fma", v_op("vfadd.vv", 8, 16, 24),
                   v_op("vfmul.vv", 0, 8, 16), 3, 16);
    run_chain_path("chain_load_to_fpu", vle(32, 8, DataBase), v_op("vfadd.vv", 0, 8, 16), 3, 16);

    // Read the last register of an integer producer, because the consumer's first micro-op follows
    // the producer's last one in the same stream and would otherwise never wait for a write
    run_chain_path("chain_int_to_int", v_op("vadd.vv", 8, 16, 24), v_op("vsub.vv", 0, 15, 16),
                   0, 30);
  endtask

  // Chain a cross-lane write into the integer stream
  task automatic test_chain_permute();
    chain_warm_up();
    run_chain_path("chain_permute_to_int", v_op("vslidedown.vi", 8, 16, 1),
                   v_op("vadd.vv", 0, 8, 16), 3, 16);
  endtask

  // Chaining hazards at the write report boundary

  localparam longint unsigned HazardStoreBase = DataBase + 8 * 4096;

  // Run a stream in which the watched word has two writers before its first reader. Every lane
  // must have written the word twice before the reader leaves, so a younger writer that passed
  // the older one or a reader that left after one write both fail here and in the dump.
  task automatic run_double_write(string name, tb_program_t stream, int unsigned word,
                                  string reader_port);
    $display("  %s: two writers of word %0d, then %s micro-op reading it", name, word,
             reader_port);
    clear_probes();
    chain_word = word;
    probe_enable = 1'b1;
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    $display("  word %0d first granted at cycle %0d, last written at %0d, first read by %s micro-op at %0d",
             word, chain_grant_first, chain_write_last, chain_read_port, chain_read_first);

    // Check the reader against both writes
    if (chain_read_port != reader_port) begin
      mismatch($sformatf("%s: word %0d first read by %s micro-op, expected %s", name, word,
                         chain_read_port == "" ? "no" : chain_read_port, reader_port));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (chain_grants[lane] != 2 || chain_writes[lane] != 2) begin
        mismatch($sformatf("%s: lane %0d granted word %0d %0d times and wrote it %0d times before its first reader",
                           name, lane, word, chain_grants[lane], chain_writes[lane]));
      end
    end
    if (chain_read_first != 0 && chain_read_first <= chain_write_last) begin
      mismatch($sformatf("%s: word %0d read at cycle %0d, not after its last write at %0d", name,
                         word, chain_read_first, chain_write_last));
    end
  endtask

  // Dependent chains at LMUL 1 and a short vl, FMA to FP add to integer to store, each chain's
  // integer result feeding the next chain's FMA
  task automatic run_short_chains(int unsigned count);
    tb_program_t stream;
    int unsigned lengths[$];
    int unsigned source;
    string shown;

    // Draw vl 8 first, for the watched chain, then 1 to 7 in random order, then at random
    lengths.push_back(8);
    for (int length = 1; length < 8; length++) begin
      lengths.insert(1 + gen.rnd(lengths.size()), length);
    end
    while (lengths.size() < count) lengths.push_back(1 + gen.rnd(8));

    // Build the chains on v1 to v6, v9 to v14 and v17 to v22 in turn
    source = 24;
    foreach (lengths[i]) begin
      int unsigned first;
      first = 1 + 8 * (i % 3);
      stream.push_back(gen.set_vtype(lengths[i], 32, 0));
      stream.push_back(v_op("vfmul.vv", first, source, first + 1));
      stream.push_back(v_op("vfadd.vv", first + 2, first, first + 3));
      stream.push_back(v_op("vadd.vv", first + 4, first + 2, first + 5));
      stream.push_back(vse(32, first + 4, HazardStoreBase + 4096 + i * 64));
      source = first + 4;
    end
    shown = "";
    foreach (lengths[i]) shown = {shown, $sformatf(" %0d", lengths[i])};
    $display("  %0d chains of vfmul.vv, vfadd.vv, vadd.vv and vse32.v at e32 LMUL 1, vl%s",
             lengths.size(), shown);

    // Watch v1 word 0, which the first chain's FP add reads
    clear_probes();
    chain_word = 2;
    probe_enable = 1'b1;
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    report_chain("chain_hazards_short_fma_to_fpu", -1.0);
  endtask

  task automatic test_chain_hazards();
    tb_program_t stream;
    chain_warm_up();

    // Store chained on an FMA producer
    chain_watch_store = 1'b1;
    run_chain_path("chain_hazards_fma_to_store", v_op("vfmul.vv", 8, 16, 24),
                   vse(32, 8, HazardStoreBase), 3, 16, -1.0);
    chain_watch_store = 1'b0;
    $display("  the LSU read word 16 from the lanes at cycle %0d", chain_store_lane_read);
    if (chain_read_port != "an LSU store-data") begin
      mismatch($sformatf("store chain: word 16 first read by %s micro-op", chain_read_port));
    end
    if (chain_store_lane_read == 0) mismatch("store chain: the LSU never read word 16");
    else if (chain_store_lane_read <= chain_write_first) begin
      mismatch($sformatf("store chain: lane read of word 16 at cycle %0d, bank write at %0d",
                         chain_store_lane_read, chain_write_first));
    end

    // Younger writers from faster paths behind an FMA write
    stream.delete();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfmul.vv", 8, 16, 24));
    stream.push_back(v_op("vadd.vv", 8, 16, 24));
    stream.push_back(v_op("vfadd.vv", 0, 8, 16));
    run_double_write("chain_hazards_waw_int", stream, 16, "an FPU");

    stream.delete();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfmul.vv", 8, 16, 24));
    stream.push_back(v_op("vfadd.vv", 8, 24, 16));
    stream.push_back(v_op("vadd.vv", 0, 8, 16));
    run_double_write("chain_hazards_waw_fpu", stream, 16, "an INT");

    // Hold the FMA back behind a divide, so the load's data for v8 is in the LSU long before
    // the FMA writes v8
    stream.delete();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfdiv.vv", 16, 16, 24));
    stream.push_back(v_op("vfmul.vv", 8, 16, 24));
    stream.push_back(vle(32, 8, DataBase + 512));
    stream.push_back(v_op("vfadd.vv", 0, 8, 24));
    run_double_write("chain_hazards_waw_load", stream, 16, "an FPU");

    stream.delete();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfmul.vv", 8, 16, 24));
    stream.push_back(v_op("vadd.vv", 8, 24, 16));
    stream.push_back(vse(32, 8, HazardStoreBase + 1024));
    chain_watch_store = 1'b1;
    run_double_write("chain_hazards_waw_store", stream, 16, "an LSU store-data");
    chain_watch_store = 1'b0;

    // Younger writers behind FMA and store readers
    $display("  chain_hazards_war: vfmul.vv and vse32.v read v8, each followed by a writer of v8");
    stream.delete();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfmul.vv", 0, 8, 16));
    stream.push_back(v_op("vadd.vv", 8, 16, 24));
    stream.push_back(vse(32, 8, HazardStoreBase + 1536));
    stream.push_back(v_op("vxor.vv", 8, 24, 0));
    add_dump(stream);
    run_program(stream);

    // Cross-lane readers chained on an FMA producer
    chain_watch_cross = 1'b1;
    run_chain_path("chain_hazards_fma_to_slide", v_op("vfmul.vv", 8, 16, 24),
                   v_op("vslidedown.vi", 0, 8, 3), 3, 16, -1.0);

    // Keep the gather indices below VLMAX, so that every element of v15 is read
    stream.delete();
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(v_op("vand.vi", 24, 24, 15));
    add_dump(stream);
    run_program(stream);
    run_chain_path("chain_hazards_fma_to_gather", v_op("vfmul.vv", 8, 16, 24),
                   v_op("vrgather.vv", 0, 15, 24), 0, 31, -1.0);
    chain_watch_cross = 1'b0;

    // Short chains back to back
    run_short_chains(16);
  endtask

  task automatic test_perf_copy();
    tb_program_t stream;
    real rate;
    setup_perf_env();
    run_init_only();
    clear_probes();
    probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int i = 0; i < 64; i++) begin
      stream.push_back(vle(32, 8, DataBase + i * 512));
      stream.push_back(vse(32, 8, DataBase + 8 * 4096 + i * 512));
    end
    run_program(stream, 1'b0);
    probe_enable = 1'b0;

    // Dump the registers after the measured window
    stream.delete();
    add_dump(stream);
    run_program(stream);
    rate = (w_last > ar_first) ? 100.0 * real'(w_bytes) / real'(32 * (w_last - ar_first + 1)) : 0.0;
    $display("  %0d bytes read, %0d bytes written from cycle %0d to %0d", r_bytes, w_bytes,
             ar_first, w_last);
    report_perf("copy_vle32_vse32_lmul8", rate, 80.0, "% of 32 B/cycle");
  endtask

  task automatic test_dr12();
    tb_program_t stream;
    real rate;
    setup_perf_env();
    run_init_only();
    clear_probes();
    probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int i = 0; i < 16; i++) stream.push_back(v_op("vfmacc.vv", (i % 2) * 8, 16, 24));
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    rate = (fma_last_cycle > fma_first_cycle)
        ? real'(fma_uop_cycles) / real'(fma_last_cycle - fma_first_cycle + 1) : 0.0;
    report_perf("lmul8_vfmacc_vv_uops_per_cycle", 100.0 * rate, -1.0, "%");
  endtask

  // LMUL=8 vfmacc.vv with two accumulators, measured once every register is in the SEW layout
  task automatic test_perf_fmacc_vv();
    tb_program_t stream;
    int unsigned widths[3] = '{16, 32, 64};
    real busy;
    setup_perf_env();
    run_init_only();
    foreach (widths[w]) begin
      int unsigned vlmax;
      vlmax = 8 * VLENB * 8 / widths[w];

      // Warm up, so the reshuffles of all four groups finish before the measurement. The dump
      // stores wait for the warm-up writes, and the drain waits for the stores.
      stream.delete();
      stream.push_back(gen.set_vtype(vlmax, widths[w], 3));
      for (int i = 0; i < 2; i++) stream.push_back(v_op("vfmacc.vv", i * 8, 16, 24));
      add_dump(stream);
      run_program(stream, 1'b0);

      // Measure sixteen instructions
      stream.delete();
      clear_probes();
      probe_enable = 1'b1;
      stream.push_back(gen.set_vtype(vlmax, widths[w], 3));
      for (int i = 0; i < 16; i++) stream.push_back(v_op("vfmacc.vv", (i % 2) * 8, 16, 24));
      add_dump(stream);
      run_program(stream);
      probe_enable = 1'b0;
      busy = (fma_last_cycle > fma_first_cycle)
          ? 100.0 * real'(fma_uop_cycles) / real'(fma_last_cycle - fma_first_cycle + 1) : 0.0;
      $display("  e%0d: %0d FMA micro-op cycles over %0d cycles", widths[w], fma_uop_cycles,
               fma_last_cycle - fma_first_cycle + 1);
      report_perf($sformatf("lmul8_vfmacc_vv_e%0d_fma_busy", widths[w]), busy, 90.0, "%");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Programs run on Spike and replayed into the block
  // ---------------------------------------------------------------------------

  localparam int unsigned TraceFirst = 4;
  spw_sw_trace_pkg::sw_trace spike_run;
  int unsigned spike_checked;

  // Spike completed every instruction, so each report must be clean and carry Spike's result
  function automatic void check_spike_result(tb_retired_t record);
    spw_sw_trace_pkg::sw_step step;
    int position;
    position = record.index - int'(TraceFirst);
    if (spike_run == null || position < 0 || position >= spike_run.steps.size()) return;
    step = spike_run.steps[position];
    if (record.report.status != RPT_DONE) begin
      mismatch($sformatf("step %0d '%s': status %0d cause %0d tval %h, Spike completed it",
                         position, record.entry.text, record.report.status, record.report.cause,
                         record.report.tval));
      return;
    end
    if (step.scalar_kind == spw_sw_trace_pkg::ScalarNone) return;
    spike_checked++;
    if (!record.report.result_valid || record.report.result != step.scalar) begin
      mismatch($sformatf("step %0d '%s': result %h (valid %0d), Spike wrote %h", position,
                         record.entry.text, record.report.result, record.report.result_valid,
                         step.scalar));
    end
  endfunction

  // Replay a trace from spike_trace.py, named by +trace= or found in +replay_dir=
  task automatic test_spike_replay(string program_name);
    tb_program_t stream;
    string directory;
    string path;
    longint unsigned base;
    if (program_name == "") begin
      if (!$value$plusargs("trace=%s", path)) path = "";
    end else begin
      if (!$value$plusargs("replay_dir=%s", directory)) directory = "build/tb/spike";
      path = {directory, "/", program_name, ".trace"};
    end
    $display("  replaying %s", path);
    spike_run = new();
    if (path == "" || !spike_run.read(path)) begin
      mismatch($sformatf("cannot read the trace '%s'", path));
      spike_run = null;
      return;
    end
    u_core.set_seed(64'd11);
    u_mem.set_seed(64'd12);
    u_tlb.set_seed(64'd13);
    u_mem.set_reorder(1'b1);

    // Zero every register first, as Spike starts
    for (int i = 0; i < 32 * VLENB; i++) preload(InitBase + i, 8'h00);
    for (int group = 0; group < 4; group++) begin
      stream.push_back(vlre(8, 8, group * 8, InitBase + group * 8 * VLENB));
    end

    // Load the program image and its vector stream
    foreach (spike_run.image[address]) preload(address, spike_run.image[address]);
    foreach (spike_run.steps[i]) begin
      stream.push_back(raw(spike_run.steps[i].insn, spike_run.steps[i].rs1, spike_run.steps[i].rs2,
                           spike_run.steps[i].frs1));
    end
    $display("  %0d vector instructions, %0d image bytes", spike_run.steps.size(),
             spike_run.image.size());
    spike_checked = 0;
    spike_check_enable = 1'b1;
    add_dump(stream);
    run_program(stream);
    spike_check_enable = 1'b0;
    if (err_irq) mismatch("error interrupt raised");

    // Final registers and stored bytes against Spike
    base = DumpBase + (dump_count - 1) * DumpBytes;
    for (int reg_index = 0; reg_index < 32; reg_index++) begin
      for (int j = 0; j < VLENB; j++) begin
        byte unsigned value;
        value = dut_byte_at(base + reg_index * VLENB + j);
        if (value != spike_run.final_vreg[reg_index][j*8+:8]) begin
          mismatch($sformatf("v%0d byte %0d: %02h, Spike %02h", reg_index, j, value,
                             spike_run.final_vreg[reg_index][j*8+:8]));
          break;
        end
      end
    end
    foreach (spike_run.stored[address]) begin
      if (dut_byte_at(address) != spike_run.stored[address]) begin
        mismatch($sformatf("memory %h: %02h, Spike %02h", address, dut_byte_at(address),
                           spike_run.stored[address]));
      end
    end
    $display("  %0d scalar results and %0d stored bytes compared with Spike", spike_checked,
             spike_run.stored.size());
    spike_run = null;
  endtask

  task automatic wait_program(int unsigned size);
    longint unsigned last_progress;
    longint unsigned last_reports;
    if (locate_mode) begin
      locate_program(size);
      return;
    end
    last_progress = cycle;
    last_reports = u_core.report_count;
    while (!u_core.finished()) begin
      @(negedge clk);
      if (u_core.report_count != last_reports) begin
        last_reports = u_core.report_count;
        last_progress = cycle;
      end
      if (cycle - last_progress > wait_limit(HangCycles)) begin
        mismatch($sformatf("hang: no report for %0d cycles, %0d of %0d instructions issued",
                           wait_limit(HangCycles), u_core.pc, size));
        return;
      end
    end
  endtask

  task automatic run_named_test(string name, output bit found);
    found = 1'b1;
    gen = new(seed, DataBase, DataPages);
    case (name)
      "smoke": test_smoke();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_mid_traffic": test_reset_mid_traffic();
      "reset_mid_write": test_reset_mid_write();
      "csr_forward": test_csr_forward();
      "vsetvl_forms": test_vsetvl_forms();
      "illegal_encodings": test_illegal_encodings();
      "scalar_moves": test_scalar_moves();
      "random_int": test_random("int");
      "random_fp": test_random("fp");
      "random_mem": test_random("mem");
      "random_mixed": test_random("mixed");
      "mem_traps": test_mem_traps();
      "axi_errors": test_axi_errors();
      "drain": test_drain();
      "dr01_reshuffle": test_dr01();
      "dr02_single_b": test_dr02();
      "dr03_word_progress": test_dr03();
      "dr04_mask_accumulate": test_dr04();
      "dr05_flag_order": test_dr05();
      "dr06_slow_translation": test_dr06();
      "dr07_flush": test_dr07();
      "dr08_effective_length": test_dr08();
      "mask_access_vstart": test_mask_access_vstart();
      "dr12_lmul8_banks": test_dr12();
      "perf_fmacc_vv": test_perf_fmacc_vv();
      "dr13_unreported": test_dr13();
      "widening_overlap": test_widening_overlap();
      "fwmacc_subnormal": test_fwmacc_subnormal();
      "layout_vwadd_vv_tail", "layout_vnsrl_self", "layout_vmseq_masked", "layout_vmadc_overlap",
          "layout_vwadd_wv", "layout_vnsra_wv", "layout_vfwmacc_overlap", "layout_vmerge_v0",
          "layout_vminu_v0", "layout_vfwsub_v0", "vmvnr_vstart":
      test_layout(name);
      "random_mem32_vmadc", "random_mixed41_vfrsub", "random_mixed42_vfwadd", "reset_mid3_vnsrl":
      test_reduced(name);
      "perf_sgemm": test_perf_sgemm(0);
      "perf_sgemm_wide": test_perf_sgemm(1);
      "perf_sgemm_single": test_perf_sgemm(2);
      "perf_chain": test_perf_chain();
      "chain_paths": test_chain_paths();
      "chain_permute": test_chain_permute();
      "chain_hazards": test_chain_hazards();
      "perf_copy": test_perf_copy();
      "spike_saxpy": test_spike_replay("saxpy");
      "spike_intmask": test_spike_replay("intmask");
      "spike_trace": test_spike_replay("");
      default: found = 1'b0;
    endcase
  endtask

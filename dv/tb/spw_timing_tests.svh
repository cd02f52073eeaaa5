// Issue-ready, dispatch-stage and chaining tests, included in tb_top

  localparam int unsigned WindowFillCount = 36;
  localparam int unsigned GroupEgs = 16;
  localparam int unsigned ConsumerBase = 24;
  localparam int unsigned AxiLatency = 30;

  // Issue-port probes
  bit timing_probe_enable = 1'b0;
  logic issue_ready_q = 1'b0;
  logic issue_fire_q = 1'b0;
  longint unsigned held_cycles = 0;
  longint unsigned ready_falls = 0;
  longint unsigned falls_after_accept = 0;
  longint unsigned first_report_cycle = 0;
  longint unsigned traps_while_held = 0;

  // Raw-port and completion probes, lane 0 standing for every lane
  longint unsigned lsu_read_first = 0;
  longint unsigned lsu_read_last = 0;
  longint unsigned lsu_write_first = 0;
  longint unsigned lsu_write_last = 0;
  longint unsigned xln_write_last = 0;
  longint unsigned completion_at[$];
  longint unsigned int_uop_first = 0;

  // Chaining probes, per EG of the producer and of the consumer
  longint unsigned fma_issue_count = 0;
  longint unsigned fma_issue_at[GroupEgs];
  int unsigned fma_done_count[NUM_LANES];
  longint unsigned producer_write_at[GroupEgs];
  longint unsigned consumer_issue_at[GroupEgs];

  function automatic void clear_timing_probes();
    held_cycles = 0;
    ready_falls = 0;
    falls_after_accept = 0;
    first_report_cycle = 0;
    traps_while_held = 0;
    lsu_read_first = 0;
    lsu_read_last = 0;
    lsu_write_first = 0;
    lsu_write_last = 0;
    xln_write_last = 0;
    completion_at.delete();
    int_uop_first = 0;
    fma_issue_count = 0;
    foreach (fma_done_count[lane]) fma_done_count[lane] = 0;
    for (int k = 0; k < GroupEgs; k++) begin
      fma_issue_at[k] = 0;
      producer_write_at[k] = 0;
      consumer_issue_at[k] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && timing_probe_enable) begin

      // Count falls of ready under a held instruction
      if (issue_valid && !issue_ready) begin
        held_cycles++;
        if (issue_ready_q) ready_falls++;
        if (issue_fire_q) falls_after_accept++;
      end
      if (report_valid && report_ready && first_report_cycle == 0) first_report_cycle = cycle;
      if (report_valid && report_ready && report.status != RPT_DONE && issue_valid && !issue_ready) begin
        traps_while_held++;
      end

      // Note raw-port traffic and completions
      if (u_vpu.lane_report[0].read_done[PORT_LSU_RD]) begin
        if (lsu_read_first == 0) lsu_read_first = cycle;
        lsu_read_last = cycle;
      end
      if (u_vpu.lane_report[0].write_done[PORT_LSU_WR]) begin
        if (lsu_write_first == 0) lsu_write_first = cycle;
        lsu_write_last = cycle;
      end
      if (u_vpu.lane_report[0].write_done[PORT_XLN_WR]) xln_write_last = cycle;
      if (u_vpu.complete_valid) completion_at.push_back(cycle);
      if (u_vpu.int_uop_valid && int_uop_first == 0) int_uop_first = cycle;

      // Note the producer's FMA micro-ops and their write reports, in micro-op order per lane
      if (u_vpu.fma_uop_valid && fma_issue_count < GroupEgs) begin
        fma_issue_at[fma_issue_count] = cycle;
        fma_issue_count++;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (u_vpu.lane_report[lane].write_done[PORT_FMA] && fma_done_count[lane] < GroupEgs) begin
          if (cycle > producer_write_at[fma_done_count[lane]]) begin
            producer_write_at[fma_done_count[lane]] = cycle;
          end
          fma_done_count[lane]++;
        end
      end

      // Note the consumer's FP add micro-ops by their destination words
      if (u_vpu.fpu_uop_valid && int'(u_vpu.fpu_uop.vd_word) >= 2 * ConsumerBase
          && int'(u_vpu.fpu_uop.vd_word) < 2 * ConsumerBase + GroupEgs
          && u_vpu.fpu_uop.eg < GroupEgs && consumer_issue_at[u_vpu.fpu_uop.eg] == 0) begin
        consumer_issue_at[u_vpu.fpu_uop.eg] = cycle;
      end
    end
    issue_ready_q <= issue_ready;
    issue_fire_q  <= issue_valid && issue_ready;
  end

  // One e32 m8 FP or integer instruction on random register groups
  function automatic tb_insn_t random_m8_op();
    string fp_ops[8] = '{
        "vfadd.vv",
        "vfsub.vv",
        "vfmul.vv",
        "vfmin.vv",
        "vfmax.vv",
        "vfsgnj.vv",
        "vfmacc.vv",
        "vfadd.vf"
    };
    string int_ops[8] = '{
        "vadd.vv",
        "vsub.vv",
        "vand.vv",
        "vxor.vv",
        "vsll.vv",
        "vmul.vv",
        "vmacc.vv",
        "vadd.vx"
    };
    string name;
    int unsigned vd;
    int unsigned vs2;
    longint source;
    vd  = 8 * gen.rnd(4);
    vs2 = 8 * gen.rnd(4);
    source = 8 * gen.rnd(4);
    name = gen.coin(50) ? fp_ops[gen.rnd(8)] : int_ops[gen.rnd(8)];
    if (name == "vfadd.vf") source = box32(32'(gen.fp_special(32)));
    if (name == "vadd.vx") source = gen.rnd64();
    return v_op(name, vd, vs2, source);
  endfunction

  function automatic void add_window_fill(ref tb_program_t stream, input int unsigned count);
    for (int i = 0; i < count; i++) stream.push_back(random_m8_op());
  endfunction

  // Fail a test whose stream never pressed against a full block
  function automatic void check_ready_fell(string where);
    $display("  %s: ready fell %0d times under a held instruction, %0d of them right after an accept, %0d held cycles",
             where, ready_falls, falls_after_accept, held_cycles);
    if (falls_after_accept == 0) begin
      mismatch($sformatf("%s: issue_ready never fell right after an accept, so the window never filled",
                         where));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Issue ready against a full window
  // ---------------------------------------------------------------------------

  task automatic test_issue_ready_window_full();
    tb_program_t stream;
    $display("  40 independent vfadd.vv at e32 m8 back to back, then random e32 m8 FP and integer work");
    setup_perf_env();
    run_init_only();

    // Issue the review's case with valid held across every fall of ready
    clear_timing_probes();
    timing_probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int i = 0; i < 40; i++) stream.push_back(v_op("vfadd.vv", (i % 2) ? 24 : 0, 8, 16));
    add_dump(stream);
    run_program(stream);
    timing_probe_enable = 1'b0;
    check_ready_fell("40 vfadd.vv");

    // Fill the window again and again with a random mix
    stream.delete();
    clear_timing_probes();
    timing_probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));
    for (int round = 0; round < 4; round++) begin
      add_window_fill(stream, WindowFillCount);
      if (round % 2 == 1) add_dump(stream);
    end
    run_program(stream);
    timing_probe_enable = 1'b0;
    check_ready_fell("random e32 m8 mix");
  endtask

  // ---------------------------------------------------------------------------
  // Every dispatch hold behind a full window
  // ---------------------------------------------------------------------------

  task automatic test_issue_ready_holds();
    tb_program_t stream;
    longint unsigned trim_page;
    longint unsigned trap_page;
    $display("  full windows with a dispatch hold after each, traps in a full issue queue");
    setup_perf_env();
    u_core.set_hold_through_trap(1'b1);
    u_core.set_report_stalls(seed % 2 == 0 ? 20 : 0);
    u_core.set_flush_delay(2 + seed % 5);
    trim_page = DataBase + 6 * 4096;
    trap_page = DataBase + 8 * 4096;
    for (int page = 0; page < 4; page++) preload_fp_page(DataBase + page * 4096, 32);
    run_init_only();
    clear_timing_probes();
    timing_probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(128, 32, 3));

    // Forwarded CSR writes
    add_window_fill(stream, WindowFillCount);
    stream.push_back(csr_op("csrrw", CsrVxrm, gen.rnd(4)));
    stream.push_back(csr_op("csrrwi", CsrFrm, gen.rnd(5)));

    // Fault-only-first loads, one of them trimming vl, then vl read back
    add_window_fill(stream, WindowFillCount);
    stream.push_back(vleff(32, 16, DataBase + 1024));
    add_window_fill(stream, 8);
    stream.push_back(vleff(32, 8, trim_page - 4 * (24 + gen.rnd(64))));
    stream.push_back(csr_read(CsrVl));
    add_window_fill(stream, WindowFillCount);
    stream.push_back(gen.set_vtype(128, 32, 3));

    // Flag and fixed-point CSR accesses
    add_window_fill(stream, WindowFillCount);
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    add_window_fill(stream, WindowFillCount);
    stream.push_back(csr_op("csrrw", CsrFflags, 64'h5));
    stream.push_back(csr_op("csrrwi", CsrVxsat, 1));
    stream.push_back(csr_read(CsrVcsr));
    add_window_fill(stream, WindowFillCount);
    stream.push_back(csr_op("csrrw", CsrVcsr, 64'h3));
    stream.push_back(csr_read(CsrFcsr));
    stream.push_back(csr_op("csrrw", CsrFcsr, 64'h20));
    stream.push_back(csr_read(CsrVxsat));

    // Back-to-back vsetvl forms
    add_window_fill(stream, WindowFillCount);
    stream.push_back(vsetvli(64, vtypei(32, 2)));
    stream.push_back(vsetivli(9, 10'(vtypei(16, 1))));
    stream.push_back(vsetvl(100, 64'(vtypei(8, 3))));
    stream.push_back(gen.set_vtype(128, 32, 3));

    // Scalar results
    add_window_fill(stream, WindowFillCount);
    stream.push_back(vmv_x_s(8));
    stream.push_back(vfmv_f_s(16));
    stream.push_back(vcpop(0));
    stream.push_back(vfirst(24));

    // Reads at another width, each preceded by a reshuffle
    add_window_fill(stream, WindowFillCount);
    stream.push_back(gen.set_vtype(256, 16, 3));
    stream.push_back(v_op("vadd.vv", 24, 8, 16));
    stream.push_back(gen.set_vtype(128, 32, 3));

    // Illegal instruction and a translation fault in the middle of a full issue queue
    add_window_fill(stream, WindowFillCount);
    stream.push_back(raw(enc_opv(6'b000001, 1'b1, 2, 4, OpIvv, 6)));
    add_window_fill(stream, WindowFillCount);
    stream.push_back(vle(32, 8, trap_page - 4 * (8 + gen.rnd(100))));
    add_window_fill(stream, WindowFillCount);
    add_dump(stream);

    u_tlb.set_fault(trim_page >> PAGE_BITS, 1);
    u_tlb.set_fault(trap_page >> PAGE_BITS, 1);
    run_program(stream);
    timing_probe_enable = 1'b0;
    $display("  %0d traps, %0d of them reported while an instruction was held, %0d instructions accepted after a trap report and discarded",
             u_core.trap_count, traps_while_held, u_core.stale_accept_count);
    if (u_core.trap_count < 2) mismatch($sformatf("%0d traps, expected at least 2", u_core.trap_count));
    check_ready_fell("dispatch holds");
  endtask

  // ---------------------------------------------------------------------------
  // Chaining on writes delayed by writeback arbitration
  // ---------------------------------------------------------------------------

  // Integer, FP and load work on v0 to v7 at e32 m2, whose writes meet the producer's in the banks
  function automatic void add_bank_traffic(ref tb_program_t stream, input int unsigned count);
    string int_ops[5] = '{"vadd.vv", "vmul.vv", "vsll.vv", "vxor.vv", "vmacc.vv"};
    string fp_ops[3] = '{"vfadd.vv", "vfsgnjx.vv", "vfmin.vv"};
    stream.push_back(gen.set_vtype(32, 32, 1));
    for (int i = 0; i < count; i++) begin
      int unsigned vd;
      int unsigned vs2;
      int unsigned vs1;
      vd  = 2 * gen.rnd(4);
      vs2 = 2 * gen.rnd(4);
      vs1 = 2 * gen.rnd(4);
      case (gen.rnd(6))
        0: stream.push_back(vle(32, vd, DataBase + gen.rnd(48) * 64));
        1, 2: stream.push_back(v_op(fp_ops[gen.rnd(3)], vd, vs2, vs1));
        default: stream.push_back(v_op(int_ops[gen.rnd(5)], vd, vs2, vs1));
      endcase
    end
  endfunction

  task automatic test_chain_wb_delay();
    tb_program_t stream;
    int unsigned rounds;
    longint chain_max;
    int unsigned waiting;
    int unsigned delayed;
    $display("  vfmul.vv then dependent vfadd.vv at e32 m8 under bank-write contention");
    setup_perf_env();
    preload_fp_page(DataBase, 32);
    preload_fp_page(DataBase + 4096, 32);
    run_init_only();
    rounds = 3;
    chain_max = -1000;
    waiting = 0;
    delayed = 0;
    for (int round = 0; round < rounds; round++) begin
      longint unsigned base_latency;
      stream.delete();
      clear_timing_probes();
      timing_probe_enable = 1'b1;

      // Start contention ahead of the producer, then between producer and consumer, then behind
      add_bank_traffic(stream, 4 + gen.rnd(10));
      stream.push_back(gen.set_vtype(128, 32, 3));
      stream.push_back(v_op("vfmul.vv", 8, 16, ConsumerBase));
      add_bank_traffic(stream, gen.rnd(4));
      stream.push_back(gen.set_vtype(128, 32, 3));
      stream.push_back(v_op("vfadd.vv", ConsumerBase, 8, 16));
      add_bank_traffic(stream, 6 + gen.rnd(12));
      add_dump(stream);
      run_program(stream);
      timing_probe_enable = 1'b0;

      // Compare each consumer EG with the write report of the producer's EG it reads
      if (fma_issue_count != GroupEgs) begin
        mismatch($sformatf("round %0d: %0d producer micro-ops seen, expected %0d", round,
                           fma_issue_count, GroupEgs));
        continue;
      end
      base_latency = producer_write_at[0] - fma_issue_at[0];
      for (int k = 0; k < GroupEgs; k++) begin
        if (producer_write_at[k] == 0 || consumer_issue_at[k] == 0) begin
          mismatch($sformatf("round %0d EG %0d: producer write report at %0d, consumer issue at %0d",
                             round, k, producer_write_at[k], consumer_issue_at[k]));
          continue;
        end
        if (producer_write_at[k] - fma_issue_at[k] < base_latency) begin
          base_latency = producer_write_at[k] - fma_issue_at[k];
        end

        // Take the lag only where the consumer's previous EG had left before this write report
        if (k > 0 && consumer_issue_at[k-1] < producer_write_at[k]) begin
          longint lag;
          lag = longint'(consumer_issue_at[k]) - longint'(producer_write_at[k]);
          waiting++;
          if (lag > chain_max) chain_max = lag;
        end
      end
      for (int k = 0; k < GroupEgs; k++) begin
        if (producer_write_at[k] - fma_issue_at[k] > base_latency) delayed++;
      end
      $display("  round %0d: producer EG 0 issued at %0d and reported written at %0d, consumer EG 0 at %0d",
               round, fma_issue_at[0], producer_write_at[0], consumer_issue_at[0]);
    end
    $display("  %0d of %0d producer writes came later than the fastest, %0d consumer EGs waited for their write",
             delayed, rounds * GroupEgs, waiting);
    report_perf("chain_wb_delay_producer_writes_delayed", real'(delayed), -1.0, "EGs");
    if (waiting > 0) report_perf("chain_wb_delay_waiting_lag_max", real'(chain_max), -1.0, "cycles");
  endtask

  // ---------------------------------------------------------------------------
  // Write of v0 behind an older masked load
  // ---------------------------------------------------------------------------

  // Let every older instruction complete before a measurement, because the drain at the end of a
  // program covers memory instructions only. An fflags read is reported after everything older
  // has completed.
  task automatic settle_window();
    tb_program_t stream;
    stream.push_back(csr_read(CsrFflags));
    run_program(stream, 1'b0);
    repeat (20) @(negedge clk);
  endtask

  // A masked divide of one micro-op reads v0 with its operands as it enters the divider, so a
  // younger v0 writer may start before the divide's fixed latency has passed. Waiting for the
  // divide to complete starts it later.
  task automatic test_v0_war_turnaround();
    tb_program_t stream;
    longint start[2];
    $display("  vdiv.vv at e32 mf2, one micro-op, unmasked then masked, each followed by vmflt.vf v0");
    setup_perf_env();
    run_init_only();
    for (int masked = 0; masked < 2; masked++) begin

      // Give v0 the mask layout and the other registers the e32 layout, so no reshuffle intervenes
      stream.delete();
      stream.push_back(gen.set_vtype(8, 32, -1));
      stream.push_back(v_op("vadd.vi", 8, 8, 0));
      stream.push_back(v_op("vadd.vi", 16, 16, 0));
      stream.push_back(v_op("vadd.vi", 24, 24, 1));
      stream.push_back(v_op("vmflt.vf", 0, 16, box32(32'h3f80_0000)));
      run_program(stream, 1'b0);
      settle_window();

      // Measure from the divide's micro-op to the v0 writer's first micro-op
      stream.delete();
      clear_probes();
      clear_timing_probes();
      probe_enable = 1'b1;
      timing_probe_enable = 1'b1;
      stream.push_back(v_op("vdiv.vv", 8, 16, 24, masked == 1));
      stream.push_back(v_op("vmflt.vf", 0, 16, box32(32'h0000_0000)));
      run_program(stream, 1'b0);
      settle_window();
      probe_enable = 1'b0;
      timing_probe_enable = 1'b0;
      $display("  masked %0d: divide micro-op at cycle %0d, v0 writer's first micro-op at %0d, completions at %0d and %0d",
               masked, int_uop_first, fpu_uop_first,
               completion_at.size() > 0 ? completion_at[0] : 0,
               completion_at.size() > 1 ? completion_at[1] : 0);
      if (int_uop_first == 0 || fpu_uop_first == 0) begin
        mismatch("v0 turnaround probes saw no divide or no FP compare micro-op");
        return;
      end
      start[masked] = longint'(fpu_uop_first) - longint'(int_uop_first);
    end

    // Compare the registers once, after both rounds
    stream.delete();
    add_dump(stream);
    run_program(stream);
    report_perf("v0_war_writer_after_vdiv_e32", real'(start[0]), -1.0, "cycles");
    report_perf("v0_war_writer_after_masked_vdiv_e32", real'(start[1]), real'(IDIV_LATENCY_E32),
                "cycles", 1'b0);
  endtask

  // A masked load reads its two v0 words before its first translation, and it is reported once
  // translated, so a younger v0 writer may start before the load's first read beat returns,
  // which is 30 cycles after its first AR. Waiting for the load to complete starts it later.
  task automatic test_v0_war_masked_load();
    tb_program_t stream;
    int lmul_logs[2] = '{0, 3};
    $display("  vle32 with 30-cycle AXI data, unmasked then masked, then vmflt.vf v0 at e32 m1 and m8");
    setup_perf_env();
    preload_fp_page(DataBase, 32);
    preload_fp_page(DataBase + 4096, 32);
    run_init_only();
    for (int round = 0; round < 4; round++) begin
      int lmul_log;
      bit masked;
      string name;
      lmul_log = lmul_logs[round / 2];
      masked = round % 2 == 1;
      if (masked) name = $sformatf("v0_war_writer_after_masked_load_ar_m%0d", 1 << lmul_log);
      else name = $sformatf("v0_war_writer_after_load_ar_m%0d", 1 << lmul_log);

      // Give v0 the mask layout and the other groups the e32 layout, so no reshuffle intervenes
      stream.delete();
      stream.push_back(gen.set_vtype(16 << lmul_log, 32, lmul_log));
      stream.push_back(v_op("vadd.vi", 8, 8, 0));
      stream.push_back(v_op("vadd.vi", 16, 16, 0));
      stream.push_back(v_op("vmflt.vf", 0, 16, box32(32'h3f80_0000)));
      run_program(stream, 1'b0);
      settle_window();

      // Measure from the load's first AR to the v0 writer's first micro-op
      stream.delete();
      clear_probes();
      clear_timing_probes();
      probe_enable = 1'b1;
      timing_probe_enable = 1'b1;
      stream.push_back(vle(32, 8, DataBase + 4096 + round * 512, masked));
      stream.push_back(v_op("vmflt.vf", 0, 16, box32(32'h0000_0000)));
      run_program(stream, 1'b0);
      settle_window();
      probe_enable = 1'b0;
      timing_probe_enable = 1'b0;
      $display("  %s: load reported at cycle %0d, first AR at %0d, v0 writer's first micro-op at %0d",
               name, first_report_cycle, ar_first, fpu_uop_first);
      $display("  %s: LSU writes reported from %0d to %0d, %0d completions, the first at %0d",
               name, lsu_write_first, lsu_write_last, completion_at.size(),
               completion_at.size() > 0 ? completion_at[0] : 0);
      if (ar_first == 0 || fpu_uop_first == 0) begin
        mismatch("v0 turnaround probes saw no AR or no FP compare micro-op");
        continue;
      end
      report_perf(name, real'(longint'(fpu_uop_first) - longint'(ar_first)),
                  masked ? real'(AxiLatency) : -1.0, "cycles", 1'b0);
    end

    // Compare the registers once, after every round
    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  function automatic bit is_timing_test(string name);
    case (name)
      "issue_ready_window_full", "issue_ready_holds", "chain_wb_delay", "v0_war_turnaround",
          "v0_war_masked_load":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_timing_test(string name);
    gen = new(seed, DataBase, DataPages);
    case (name)
      "issue_ready_window_full": test_issue_ready_window_full();
      "issue_ready_holds": test_issue_ready_holds();
      "chain_wb_delay": test_chain_wb_delay();
      "v0_war_turnaround": test_v0_war_turnaround();
      default: test_v0_war_masked_load();
    endcase
  endtask

// Element-wise stress tests, included in tb_top

  // Index tables sit far above every data area, one 1 KiB slot per access, never reused
  localparam longint unsigned StressTables = DataBase + 256 * 4096;
  localparam int unsigned StressTableBytes = 1024;

  int unsigned stress_tables_used = 0;

  // ---------------------------------------------------------------------------
  // Building blocks
  // ---------------------------------------------------------------------------

  // Load index values into vs2 from a fresh table, then restore the access shape
  function automatic void add_index_table(ref tb_program_t stream, input int unsigned vs2,
                                          input int unsigned index_eew, input int index_lmul_log2,
                                          input longint unsigned values[$],
                                          input int unsigned sew, input int lmul_log2);
    longint unsigned table_base;
    table_base = StressTables + stress_tables_used * StressTableBytes;
    stress_tables_used++;
    preload_words(table_base, index_eew / 8, values);
    stream.push_back(gen.set_vtype(values.size(), index_eew, index_lmul_log2));
    stream.push_back(vle(index_eew, vs2, table_base));
    stream.push_back(gen.set_vtype(values.size(), sew, lmul_log2));
  endfunction

  // Distinct element-aligned offsets in a scrambled order, so unordered stores never collide
  function automatic void unique_offsets(output longint unsigned values[$], input int unsigned count,
                                         input int unsigned scale);
    int unsigned span;
    int unsigned key;
    span = 1;
    while (span < count) span *= 2;
    key = gen.rnd(span);
    values.delete();
    for (int i = 0; i < int'(count); i++) values.push_back(longint'((i ^ key) * scale));
  endfunction

  // Offsets drawn from a few slots, so elements of one access and of its neighbours meet
  function automatic void colliding_offsets(output longint unsigned values[$],
                                            input int unsigned count, input int unsigned slots,
                                            input int unsigned scale);
    values.delete();
    for (int i = 0; i < int'(count); i++) values.push_back(longint'(gen.rnd(slots) * scale));
  endfunction

  // One random element-wise access of the current shape, with its indices where needed
  function automatic void add_elem_access(ref tb_program_t stream, input bit store,
                                          input int unsigned vreg, input longint unsigned area,
                                          input int unsigned sew, input int lmul_log2,
                                          input int unsigned vl);
    int unsigned bytes;
    int unsigned nf;
    int unsigned regs;
    bit masked;
    bytes = sew / 8;
    regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
    nf = gen.coin(45) ? 2 + gen.rnd(7) : 1;
    if (nf * regs > 8) nf = 8 / regs;
    if (nf < 2) nf = 1;
    masked = gen.coin(25);

    // Start some accesses in mid-body, as a resumed access would
    if (gen.coin(15)) stream.push_back(csr_op("csrrwi", CsrVstart, gen.rnd(vl < 32 ? vl : 32)));
    case (gen.rnd(4))
      0: begin
        longint stride;
        case (gen.rnd(4))
          0: stride = nf * bytes;
          1: stride = -longint'(nf * bytes * (1 + gen.rnd(3)));
          2: stride = nf * bytes + bytes * gen.rnd(9);
          default: stride = 4096 + nf * bytes;
        endcase
        if (stride < 0) area += longint'(vl) * longint'(-stride);
        stream.push_back(vstrided(store, sew, vreg, area, stride, masked, nf));
      end
      1, 2: begin
        longint unsigned values[$];
        int unsigned index_eew;
        int index_lmul_log2;
        bit ordered;
        ordered = gen.coin(50);
        index_eew = 8 << gen.rnd(4);
        index_lmul_log2 = lmul_log2 + $clog2(index_eew) - $clog2(sew);
        if (index_lmul_log2 < -3 || index_lmul_log2 > 2 || (index_eew == 8 && vl * nf * bytes > 128))
        begin
          index_eew = 16;
          index_lmul_log2 = lmul_log2 + 4 - $clog2(sew);
        end
        if (index_lmul_log2 > 2) begin
          index_eew = sew;
          index_lmul_log2 = lmul_log2;
        end
        unique_offsets(values, vl, nf * bytes);
        add_index_table(stream, 24, index_eew, index_lmul_log2, values, sew, lmul_log2);
        if (gen.coin(15)) stream.push_back(csr_op("csrrwi", CsrVstart, gen.rnd(vl < 32 ? vl : 32)));
        stream.push_back(vindexed(store, ordered, index_eew, vreg, area, 24, masked, nf));
      end
      default: begin
        if (!store && gen.coin(40)) stream.push_back(vleff(sew, vreg, area, masked, nf));
        else if (store) stream.push_back(vse(sew, vreg, area, masked, nf));
        else stream.push_back(vle(sew, vreg, area, masked, nf));
      end
    endcase
  endfunction

  // Random shape, then loads and stores around the loaded data, chained through the lanes
  function automatic void add_chained_round(ref tb_program_t stream, input longint unsigned area);
    int unsigned sew;
    int lmul_log2;
    int unsigned vl;
    int unsigned regs;
    sew = 8 << gen.rnd(4);
    lmul_log2 = gen.coin(70) ? 0 : 1;
    regs = 1 << lmul_log2;
    vl = 1 + gen.rnd(gen.vlmax_of(sew, lmul_log2));
    if (gen.coin(30)) vl = gen.vlmax_of(sew, lmul_log2);
    stream.push_back(gen.set_vtype(vl, sew, lmul_log2));

    // Load, combine, store the result and the loaded group
    add_elem_access(stream, 1'b0, 8, area, sew, lmul_log2, vl);
    stream.push_back(v_op(gen.coin(50) ? "vadd.vv" : "vxor.vv", 16, 8, 16));
    stream.push_back(v_op("vsub.vx", 18, 16, gen.rnd64()));
    if (gen.coin(40)) stream.push_back(v_op("vmul.vv", 8, 8, 18));
    else stream.push_back(v_op("vadd.vv", 8, 8, 18));
    add_elem_access(stream, 1'b1, 8, area + 2048 + gen.rnd(4) * 8 * sew / 8, sew, lmul_log2, vl);
    add_elem_access(stream, 1'b1, 18, area + 1024, sew, lmul_log2, vl);

    // Trap on a reserved segment load now and then, which discards the younger accesses in flight
    if (gen.coin(6)) stream.push_back(vle(sew, 31, area, 1'b0, 2));

    // Read the stored bytes back at once, element-wise and by page
    if (gen.coin(50)) add_elem_access(stream, 1'b0, 20, area + 2048, sew, lmul_log2, vl);
    else stream.push_back(vle(sew, 20, area + 1024));
    stream.push_back(v_op("vor.vv", 16, 20, 16));
  endfunction

  // Run a stream while a second process raises and drops the drain request at random
  bit stress_drain_toggle = 1'b0;
  int unsigned stress_drain_acks = 0;

  // Count acknowledged cycles, whose rules the drain assertions of tb_top check
  always @(posedge clk) begin
    if (rst_n && stress_drain_toggle && drain_ack && drain_req_q) stress_drain_acks++;
  end

  task automatic run_with_drain_toggles(tb_program_t stream, int unsigned busy_pct);
    bit done;
    done = 1'b0;
    stress_drain_acks = 0;
    stress_drain_toggle = 1'b1;
    u_core.load(stream);
    fork
      begin
        wait_program(stream.size());
        done = 1'b1;
      end
      while (!done) begin
        drain_req = gen.coin(busy_pct);
        repeat (1 + gen.rnd(gen.coin(20) ? 400 : 40)) begin
          if (!done) @(negedge clk);
        end
      end
    join
    drain_req = 1'b0;
    @(negedge clk);
    $display("  %0d cycles with drain acknowledged during the stream", stress_drain_acks);
    drain();
    stress_drain_toggle = 1'b0;
    compare_registers();
    compare_memory();
    check_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic of element-wise accesses
  // ---------------------------------------------------------------------------

  task automatic test_stress_reset_elem();
    tb_program_t first;
    tb_program_t second;
    int unsigned delay;
    int unsigned waited;
    $display("  element-wise traffic, reset while its AXI transactions are outstanding, then an");
    $display("  element-wise stream presented from reset");
    setup_random_env();
    add_prologue(first);
    for (int round = 0; round < 40; round++) begin
      add_chained_round(first, DataBase + (1 + gen.rnd(12)) * 4096 + gen.rnd(64) * 8);
    end
    u_core.load(first);

    // Wait a random time, then until some transaction is outstanding
    delay = 300 + gen.rnd(2500);
    repeat (delay) @(negedge clk);
    waited = 0;
    while (u_mem.outstanding_reads + u_mem.outstanding_writes == 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    $display("  reset at cycle %0d after %0d reports, %0d reads and %0d writes outstanding, %0d stores counted",
             cycle, u_core.report_count, u_mem.outstanding_reads, u_mem.outstanding_writes,
             store_count);

    // Assert reset between clock edges, because it is asynchronous
    repeat (1 + gen.rnd(8)) #1;
    rst_n = 1'b0;
    #1 check_outputs_in_reset("1 time unit after reset assertion in mid-traffic");
    repeat (1 + gen.rnd(4)) @(negedge clk);
    check_outputs_in_reset("in reset after mid-traffic");

    // Start the model from what memory holds now
    model.reset();
    model_mem.copy_from(u_mem.store);
    forget_registers();

    // Element-wise accesses first, presented while reset is still asserted
    second.push_back(gen.set_vtype(16, 32, 0));
    second.push_back(vstrided(1'b0, 32, 8, DataBase + 20 * 4096 + 4, 12));
    second.push_back(vstrided(1'b1, 32, 8, DataBase + 21 * 4096 + 200, -8));
    second.push_back(vid(16));
    second.push_back(v_op("vsll.vi", 16, 16, 3));
    second.push_back(vindexed(1'b1, 1'b1, 32, 8, DataBase + 22 * 4096 + 4, 16));
    second.push_back(vle(32, 9, DataBase + 22 * 4096, 1'b0, 2));
    second.push_back(vse(32, 9, DataBase + 23 * 4096, 1'b0, 2));
    add_prologue(second);
    for (int round = 0; round < 12; round++) begin
      add_chained_round(second, DataBase + (1 + gen.rnd(12)) * 4096 + gen.rnd(64) * 8);
    end
    second.push_back(csr_op("csrrwi", CsrVstart, 0));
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

  // ---------------------------------------------------------------------------
  // AXI errors during ordered indexed stores and segment loads
  // ---------------------------------------------------------------------------

  // Mark one 32-byte block at a virtual address as an error block
  function automatic void add_error_block(longint unsigned vaddr, bit decerr);
    longint unsigned paddr;
    void'(u_tlb.map.translate(vaddr, 1'b0, paddr));
    paddr = paddr & ~longint'(31);
    u_mem.add_error_range(paddr, paddr + 31, decerr ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
  endfunction

  task automatic test_stress_axi_error_elem();
    tb_program_t stream;
    longint unsigned area;
    $display("  SLVERR and DECERR beats inside ordered indexed stores, segment loads and");
    $display("  segment fault-only-first loads, with chained users of the loaded data");
    setup_random_env();
    add_prologue(stream);

    // Ordered indexed stores with error writes in mid-access, then reads of the same bytes
    for (int round = 0; round < 4; round++) begin
      longint unsigned values[$];
      area = DataBase + (2 + round) * 4096 + gen.rnd(32) * 32;
      for (int k = 0; k < 2; k++) add_error_block(area + 32 * (1 + gen.rnd(6)), gen.coin(50));
      unique_offsets(values, 16, 12);
      add_index_table(stream, 24, 16, 0, values, 32, 0);
      stream.push_back(vindexed(1'b1, 1'b1, 16, 8, area, 24, round[0]));
      stream.push_back(vindexed(1'b1, 1'b1, 16, 10, area + 4, 24, 1'b0, 2));
      stream.push_back(vindexed(1'b0, 1'b1, 16, 12, area, 24));
      stream.push_back(vindexed(1'b0, 1'b0, 16, 13, area + 8, 24));
      stream.push_back(v_op("vadd.vv", 14, 12, 13));
      stream.push_back(vse(32, 14, DataBase + 30 * 4096 + round * 64));
    end

    // Segment loads of every kind over error blocks, nf 2 to 8
    for (int nf = 2; nf <= 8; nf++) begin
      longint unsigned values[$];
      int unsigned sew;
      sew = (nf > 4) ? 8 << gen.rnd(2) : 8 << gen.rnd(4);
      area = DataBase + (8 + nf % 4) * 4096 + gen.rnd(16) * 64;
      for (int k = 0; k < 3; k++) add_error_block(area + 32 * gen.rnd(12), gen.coin(50));
      stream.push_back(gen.set_vtype(8, sew, 0));
      stream.push_back(vle(sew, 8, area, nf % 3 == 0, nf));
      stream.push_back(vstrided(1'b0, sew, 16, area + 8, nf * sew / 8 + 8, 1'b0, nf));
      stream.push_back(v_op("vadd.vv", 24, 8, 16));
      stream.push_back(vleff(sew, 8, area + 64, 1'b0, nf));
      stream.push_back(csr_read(CsrVl));
      stream.push_back(gen.set_vtype(8, sew, 0));
      unique_offsets(values, 8, nf * sew / 8);
      add_index_table(stream, 25, sew, 0, values, sew, 0);
      stream.push_back(vindexed(1'b0, nf[0], sew, 16, area, 25, 1'b0, nf));
      stream.push_back(v_op("vxor.vv", 24, 24, 16 + nf - 1));
      stream.push_back(vse(sew, 24, DataBase + 31 * 4096 + nf * 64));
    end

    // Segment stores over error blocks
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vse(16, 8, DataBase + 8 * 4096 + 96, 1'b0, 4));
    stream.push_back(vstrided(1'b1, 16, 16, DataBase + 9 * 4096, 40, 1'b0, 5));
    add_dump(stream);
    run_program(stream);
    if (!err_irq) mismatch("err_irq low after error beats of element-wise accesses");

    // Clear the record only after the drain, because late error responses would set it again
    stream.delete();
    stream.push_back(csr_op("csrrwi", CsrErrInfo, 1));
    stream.push_back(csr_read(CsrErrInfo));
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vle(16, 20, DataBase + 40 * 4096, 1'b0, 3));
    stream.push_back(vse(16, 20, DataBase + 41 * 4096, 1'b0, 3));
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Drain requests with element-wise stores outstanding
  // ---------------------------------------------------------------------------

  task automatic test_stress_drain_elem();
    tb_program_t stream;
    $display("  element-wise stores under slow write responses, drain raised and dropped at random,");
    $display("  then drain held through a whole stream");
    setup_random_env();
    u_mem.set_latency(20, 90);
    add_prologue(stream);
    for (int round = 0; round < 30; round++) begin
      add_chained_round(stream, DataBase + (1 + gen.rnd(12)) * 4096 + gen.rnd(64) * 8);
    end
    stream.push_back(csr_op("csrrwi", CsrVstart, 0));
    add_dump(stream);
    run_with_drain_toggles(stream, 50);

    // Hold drain high from the first instruction to the last
    stream.delete();
    for (int round = 0; round < 15; round++) begin
      add_chained_round(stream, DataBase + (1 + gen.rnd(12)) * 4096 + gen.rnd(64) * 8);
    end
    stream.push_back(csr_op("csrrwi", CsrVstart, 0));
    add_dump(stream);
    run_with_drain_toggles(stream, 100);
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back indexed accesses sharing bytes
  // ---------------------------------------------------------------------------

  task automatic test_stress_index_overlap();
    tb_program_t stream;
    $display("  ordered and unordered indexed loads and stores back to back on a few shared words,");
    $display("  across a page boundary, at mixed widths");
    setup_random_env();
    u_mem.set_latency(1, 80);
    add_prologue(stream);
    for (int round = 0; round < 24; round++) begin
      longint unsigned area;
      longint unsigned values[$];
      int unsigned sew;
      int unsigned index_eew;
      int unsigned vl;
      bit store;
      bit ordered;
      sew = 8 << gen.rnd(3);
      vl = 4 + gen.rnd(12);
      area = DataBase + (3 + round % 3) * 4096 - 32;
      store = gen.coin(55);
      ordered = gen.coin(50);
      index_eew = gen.coin(50) ? 16 : 32;

      // An unordered store needs distinct addresses, every other access may repeat them
      if (store && !ordered) unique_offsets(values, vl, sew / 8);
      else colliding_offsets(values, vl, 12, sew / 8);
      add_index_table(stream, 24, index_eew, (index_eew > sew) ? $clog2(index_eew / sew) : 0,
                      values, sew, 0);
      stream.push_back(vindexed(store, ordered, index_eew, 8 + round % 4, area, 24, gen.coin(20)));
      if (gen.coin(30)) stream.push_back(v_op("vadd.vi", 8 + (round + 1) % 4, 8 + round % 4, 3));
      if (gen.coin(25)) stream.push_back(vle(sew, 12, area, 1'b0, 2));
      if (gen.coin(25)) stream.push_back(vstrided(1'b1, sew, 14, area + 16, sew / 8));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Long random mix of element-wise and page accesses with chained arithmetic
  // ---------------------------------------------------------------------------

  task automatic test_stress_mem_chain();
    tb_program_t stream;
    $display("  long random mix of element-wise loads and stores with chained arithmetic,");
    $display("  page faults and backpressure");
    setup_random_env();
    u_tlb.set_latency(2 + gen.rnd(40));
    add_random_faults(3, 0);
    add_prologue(stream);
    for (int round = 0; round < 120; round++) begin
      add_chained_round(stream, DataBase + (1 + gen.rnd(12)) * 4096 + gen.rnd(64) * 8);
      if (round % 40 == 39) begin
        stream.push_back(csr_op("csrrwi", CsrVstart, 0));
        add_dump(stream);
      end
    end
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Index ring behind a store whose data reads wait
  // ---------------------------------------------------------------------------

  task automatic test_index_ring_behind_store();
    tb_program_t stream;
    $display("  vse32.v of a long vfdiv result, then two vluxei64.v at e8 with sixteen index groups");
    setup_random_env();
    add_prologue(stream);

    // Build the 64-bit offsets first, so only the store's data waits
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 3));

    // Store a register of the divide group, then the two indexed loads
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(v_op("vfdiv.vv", 0, 24, 24));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vse(32, 4, DataBase + 2 * 4096));
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(vindexed(1'b0, 1'b0, 64, 8, DataBase + 3 * 4096, 16));
    stream.push_back(vindexed(1'b0, 1'b0, 64, 9, DataBase + 4 * 4096 + 8, 16));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic run_stress_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "stress_reset_elem": test_stress_reset_elem();
      "stress_axi_error_elem": test_stress_axi_error_elem();
      "stress_drain_elem": test_stress_drain_elem();
      "stress_index_overlap": test_stress_index_overlap();
      "stress_mem_chain": test_stress_mem_chain();
      "index_ring_behind_store": test_index_ring_behind_store();
      default: found = 1'b0;
    endcase
  endtask

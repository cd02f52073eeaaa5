// Robustness stream tests, included in tb_top

  // Faults go to data pages 8 to 31, FP edge values and AXI errors to pages of their own. The
  // error pages lie past the reach of the generator's page-sized strides (512 elements), so no
  // other access meets an error block.
  localparam int unsigned RobustFaultFirst = 8;
  localparam int unsigned RobustFaultPages = 24;
  localparam int unsigned RobustDataPages = 32;
  localparam longint unsigned RobustEdgeBase = DataBase + 48 * 4096;
  localparam longint unsigned RobustErrorBase = DataBase + 1024 * 4096;
  localparam int unsigned RobustSegments = 6;
  localparam int unsigned RobustSlots = 50;

  // Timing draws come from a generator of their own, so the streams never depend on the design
  tb_stream_gen robust_timing;
  int unsigned robust_error_pages = 0;

  // Give the model the response kind of each erroring byte, so the record compares in full
  class robust_mem_cb extends tb_mem_cb;
    function new(tb_page_map map, tb_mem_store dut_store, tb_mem_store model_store);
      super.new(map, dut_store, model_store);
    endfunction

    virtual function logic [1:0] error_resp(longint unsigned paddr);
      return dut_store.block_resp(paddr);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bad inputs that need the page map, the AXI model or index tables
  // ---------------------------------------------------------------------------

  function automatic longint unsigned robust_address(int unsigned bytes);
    return (DataBase + gen.rnd(RobustDataPages * 4096 - 1024)) & ~longint'(bytes - 1);
  endfunction

  // Fill one page per FP width with subnormals, signaling NaNs and other special values
  function automatic void preload_edge_pages();
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      sew = 16 << page;
      for (int i = 0; i < 4096 / int'(sew / 8); i++) begin
        logic [63:0] value;
        value = gen.fp_edge(sew);
        for (int b = 0; b < int'(sew / 8); b++) begin
          preload(RobustEdgeBase + page * 4096 + i * (sew / 8) + b, value[b*8+:8]);
        end
      end
    end
  endfunction

  // Load two groups from an edge page, then FP instructions on them, widening forms included
  function automatic void add_edge_fp(ref tb_program_t stream);
    int unsigned sew;
    int lmul_log2;
    int unsigned regs;
    int unsigned first;
    int unsigned second;
    longint unsigned page;
    sew = 16 << gen.rnd(3);
    lmul_log2 = $clog2(sew) - 6 + int'(gen.rnd(9 - $clog2(sew)));
    regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
    page = RobustEdgeBase + ($clog2(sew) - 4) * 4096;
    stream.push_back(gen.set_vtype(1 + gen.rnd(gen.vlmax_of(sew, lmul_log2)), sew, lmul_log2));
    first = regs * gen.rnd(32 / regs);
    second = regs * gen.rnd(32 / regs);
    stream.push_back(vle(sew, first, page + (gen.rnd(3840) & ~(sew / 8 - 1))));
    stream.push_back(vle(sew, second, page + (gen.rnd(3840) & ~(sew / 8 - 1))));
    for (int i = 0; i < 1 + int'(gen.rnd(3)); i++) stream.push_back(gen.fp_insn_on(first, second));
    if (gen.coin(30)) stream.push_back(csr_read(CsrFflags));
  endfunction

  // An access with an element address that is not a multiple of its size
  function automatic void add_misaligned(ref tb_program_t stream);
    int unsigned eew;
    int lmul_log2;
    int unsigned regs;
    int unsigned vl;
    int unsigned offset;
    int unsigned vd;
    longint unsigned area;
    eew = 16 << gen.rnd(3);
    lmul_log2 = int'(gen.rnd(2));
    regs = 1 << lmul_log2;
    vl = 1 + gen.rnd(gen.vlmax_of(eew, lmul_log2));
    offset = 1 + gen.rnd(eew / 8 - 1);
    vd = regs * gen.rnd(16 / regs);
    area = robust_address(64);
    stream.push_back(gen.set_vtype(vl, eew, lmul_log2));
    case (gen.rnd(6))
      0: stream.push_back(vle(eew, vd, area + offset, gen.coin(30)));
      1: stream.push_back(vse(eew, vd, area + offset, gen.coin(30)));
      2: stream.push_back(vstrided(gen.coin(50), eew, vd, area, eew / 8 * (1 + gen.rnd(3)) + offset,
                                   gen.coin(30)));
      3: stream.push_back(vle(eew, vd, area + offset, 1'b0, 2));
      4: stream.push_back(vlre(1 << gen.rnd(4), eew, 8 * gen.rnd(4), area + offset));
      default: begin
        longint unsigned values[$];
        unique_offsets(values, vl, eew / 8);
        values[gen.rnd(vl)] += offset;
        add_index_table(stream, 24, 16, lmul_log2 + 4 - $clog2(eew), values, eew, lmul_log2);
        stream.push_back(vindexed(gen.coin(40), gen.coin(50), 16, vd, area, 24, gen.coin(20)));
      end
    endcase
  endfunction

  // A page or access fault at a chosen element, also of a fault-only-first load
  function automatic void add_page_fault(ref tb_program_t stream);
    longint unsigned page;
    int unsigned eew;
    int lmul_log2;
    int unsigned regs;
    int unsigned vl;
    int unsigned element;
    int unsigned vd;
    page = DataBase + (RobustFaultFirst + gen.rnd(RobustFaultPages)) * 4096;
    u_tlb.set_fault(page >> PAGE_BITS, 1 + gen.rnd(2), gen.coin(20));
    eew = 8 << gen.rnd(4);
    lmul_log2 = int'(gen.rnd(2));
    regs = 1 << lmul_log2;
    vl = 1 + gen.rnd(gen.vlmax_of(eew, lmul_log2));
    element = gen.rnd(vl);
    vd = regs * gen.rnd(16 / regs);
    stream.push_back(gen.set_vtype(vl, eew, lmul_log2));
    case (gen.rnd(7))
      0: begin
        if (gen.coin(50)) stream.push_back(vle(eew, vd, page - element * eew / 8, gen.coin(20)));
        else stream.push_back(vse(eew, vd, page - element * eew / 8, gen.coin(20)));
      end
      1: begin
        stream.push_back(vleff(eew, vd, page - element * eew / 8, gen.coin(20)));
        stream.push_back(csr_read(CsrVl));
      end
      2: begin
        longint unsigned stride;
        stride = 64 * (1 + gen.rnd(4));
        stream.push_back(vstrided(gen.coin(50), eew, vd, page - element * stride, stride,
                                  gen.coin(20)));
      end
      3: begin
        int unsigned fields;
        int unsigned field;
        longint unsigned base;
        fields = 2 + gen.rnd(3);
        field = gen.rnd(fields);
        base = page - (element * fields + field) * eew / 8;
        case (gen.rnd(3))
          0: stream.push_back(vle(eew, vd, base, gen.coin(20), fields));
          1: stream.push_back(vse(eew, vd, base, gen.coin(20), fields));
          default: stream.push_back(vleff(eew, vd, base, gen.coin(20), fields));
        endcase
        if (gen.coin(50)) stream.push_back(csr_read(CsrVl));
      end
      4: begin
        int unsigned count;
        count = 1 << gen.rnd(4);
        if (gen.coin(50)) begin
          stream.push_back(vlre(count, eew, count * gen.rnd(32 / count),
                                page - gen.rnd(count * VLENB / (eew / 8)) * eew / 8));
        end else begin
          stream.push_back(vsr(count, count * gen.rnd(32 / count), page - gen.rnd(count * VLENB)));
        end
      end
      5: begin
        if (gen.coin(50)) stream.push_back(vlm(gen.rnd(32), page - gen.rnd((vl + 7) / 8)));
        else stream.push_back(vsm(gen.rnd(32), page - gen.rnd((vl + 7) / 8)));
      end
      default: begin
        longint unsigned values[$];
        int unsigned scale;
        scale = eew / 8 * (1 + gen.rnd(4));
        for (int i = 0; i < int'(vl); i++) values.push_back(longint'(i * scale));
        add_index_table(stream, 24, 32, lmul_log2 + 5 - $clog2(eew), values, eew, lmul_log2);
        stream.push_back(vindexed(gen.coin(40), gen.coin(50), 32, vd, page - element * scale, 24,
                                  gen.coin(20)));
      end
    endcase
  endfunction

  // One erroring block on a fresh page and one access that meets it exactly once. Successive
  // accesses take SLVERR and DECERR on loads and on stores in turn.
  function automatic void add_error_access(ref tb_program_t stream);
    longint unsigned page;
    longint unsigned block;
    int unsigned eew;
    int unsigned vl;
    int unsigned kind;
    page = RobustErrorBase + robust_error_pages * 4096;
    block = page + 1024 + gen.rnd(64) * 32;
    add_error_block(block, robust_error_pages[0]);
    kind = robust_error_pages[1] ? 1 + 2 * gen.rnd(2) : 2 * gen.rnd(3);
    robust_error_pages++;
    eew = 8 << gen.rnd(4);
    case (kind)

      // Unit-stride load over the block and its neighbours
      0: begin
        longint unsigned base;
        base = block - 32 * gen.rnd(3);
        vl = int'((block - base + 32) / (eew / 8)) + gen.rnd(16);
        stream.push_back(gen.set_vtype(vl, eew, 1));
        stream.push_back(vle(eew, 2 * gen.rnd(16), base));
      end

      // Strided load or store with one element in the block, each element a beat of its own
      1, 2: begin
        longint unsigned stride;
        int unsigned element;
        stride = 32 * (1 + gen.rnd(3));
        vl = 4 + gen.rnd(12);
        element = gen.rnd(vl);
        stream.push_back(gen.set_vtype(vl, eew, 1));
        stream.push_back(vstrided(kind == 1, eew, 8 * gen.rnd(4),
                                  block + gen.rnd(32 / (eew / 8)) * (eew / 8) - element * stride,
                                  stride));
      end

      // Unit-stride store inside the block, a single-beat burst
      3: begin
        int unsigned first;
        first = gen.rnd(32 / (eew / 8));
        vl = 1 + gen.rnd(32 / (eew / 8) - first);
        stream.push_back(gen.set_vtype(vl, eew, 0));
        stream.push_back(vse(eew, 8 * gen.rnd(4), block + first * (eew / 8)));
      end

      // Indexed load with every element in a block of its own
      default: begin
        longint unsigned values[$];
        int unsigned element;
        vl = 4 + gen.rnd(12);
        element = gen.rnd(vl);
        unique_offsets(values, vl, 32);
        add_index_table(stream, 24, 32, 6 - $clog2(eew), values, eew, 1);
        stream.push_back(vindexed(1'b0, gen.coin(50), 32, 8, block - values[element], 24));
      end
    endcase
  endfunction

  // Read the error record back after a drain, and clear it now and then
  function automatic void add_record_check(ref tb_program_t stream);
    stream.push_back(csr_read(CsrErrAddr));
    stream.push_back(csr_read(CsrErrInfo));
    if (gen.coin(70)) begin
      stream.push_back(csr_op("csrrwi", CsrErrInfo, 1));
      stream.push_back(csr_read(CsrErrInfo));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------

  // Ordinary instruction of any class at the shape the stream has reached
  function automatic void add_ordinary(ref tb_program_t stream);
    case (gen.rnd(9))
      0: stream.push_back(gen.random_config_insn(1'b0));
      1, 2: stream.push_back(gen.random_int_insn());
      3: stream.push_back(gen.random_fp_insn());
      4: stream.push_back(gen.random_mem_insn());
      5: gen.add_mem_ext(stream);
      6: stream.push_back(gen.random_fdiv_insn());
      7: stream.push_back(gen.random_intmul_insn());
      default: stream.push_back(gen.random_permute_insn());
    endcase
  endfunction

  // One bad input of the robustness list
  function automatic void add_bad_input(ref tb_program_t stream);
    longint unsigned base;
    base = robust_address(8);
    case (gen.rnd(12))
      0: stream.push_back(gen.reserved_insn(base));
      1: gen.add_bad_shape(stream, base);
      2: gen.add_bad_overlap(stream, base);
      3: gen.add_vill(stream, base);
      4: gen.add_vl_zero(stream, base);
      5: gen.add_vstart_past_vl(stream, base);
      6: stream.push_back(gen.bad_scalar_fp_insn());
      7: add_edge_fp(stream);
      8: add_misaligned(stream);
      default: add_page_fault(stream);
    endcase
  endfunction

  // One segment: an optional error access first, then ordinary and bad instructions mixed
  function automatic void add_robust_segment(ref tb_program_t stream, input bit error_access);
    if (gen.coin(40)) add_random_faults(1, 0);
    if (error_access) add_error_access(stream);
    for (int slot = 0; slot < int'(RobustSlots); slot++) begin
      if (gen.coin(45)) add_bad_input(stream);
      else add_ordinary(stream);
    end
    stream.push_back(csr_op("csrrwi", CsrVstart, 0));
    add_dump(stream);
  endfunction

  // Run a stream while drain rises and falls at random. A stream that follows a reset is
  // presented while reset is still asserted. With a reset point, assert reset once the core model
  // has issued that far, and return with reset held.
  task automatic run_robust_stream(tb_program_t stream, input bit after_reset, input int reset_point,
                                   output bit was_reset);
    bit done;
    longint unsigned start;
    longint unsigned reports;
    done = 1'b0;
    was_reset = 1'b0;
    u_core.load(stream);
    if (after_reset) begin
      u_core.set_issue_in_reset(1'b1);
      @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      u_core.set_issue_in_reset(1'b0);
    end
    stress_drain_acks = 0;
    stress_drain_toggle = 1'b1;
    fork
      begin
        if (reset_point < 0) begin
          wait_program(stream.size());
        end else begin
          start = cycle;
          reports = u_core.report_count;
          while (u_core.pc < reset_point && !u_core.finished()) begin
            @(negedge clk);
            if (u_core.report_count != reports) begin
              reports = u_core.report_count;
              start = cycle;
            end
            if (cycle - start > wait_limit(HangCycles)) begin
              mismatch($sformatf("hang: no report for %0d cycles before the reset point, %0d of %0d issued",
                                 wait_limit(HangCycles), u_core.pc, stream.size()));
              break;
            end
          end
          repeat (robust_timing.rnd(40)) @(negedge clk);
          was_reset = 1'b1;
        end
        done = 1'b1;
      end
      while (!done) begin
        drain_req = robust_timing.coin(30);
        repeat (1 + robust_timing.rnd(robust_timing.coin(20) ? 300 : 30)) begin
          if (!done) @(negedge clk);
        end
      end
    join
    drain_req = 1'b0;
    @(negedge clk);
    stress_drain_toggle = 1'b0;
    if (!was_reset) return;

    // Assert reset between clock edges, because it is asynchronous
    $display("  reset at cycle %0d after %0d reports at position %0d of %0d, %0d reads and %0d writes outstanding",
             cycle, u_core.report_count, u_core.pc, stream.size(), u_mem.outstanding_reads,
             u_mem.outstanding_writes);
    repeat (1 + robust_timing.rnd(8)) #1;
    rst_n = 1'b0;
    #1 check_outputs_in_reset("1 time unit after reset assertion in the robustness stream");
    repeat (1 + robust_timing.rnd(4)) @(negedge clk);
    check_outputs_in_reset("in reset during the robustness stream");

    // Let the checker take the last reports first, then start the model from memory as it is
    @(negedge clk);
    model.reset();
    model_mem.copy_from(u_mem.store);
    forget_registers();
  endtask

  task automatic test_random_robust(bit with_resets);
    robust_mem_cb callback;
    int reset_segments[$];
    bit in_reset;
    $display("  random stream of every bad input of the robustness list among ordinary instructions,");
    if (with_resets) $display("  with faults, AXI errors, stray flushes, random drains and resets");
    else $display("  with faults, AXI errors, stray flushes and random drains");
    setup_random_env();
    robust_timing = new(seed * 29 + 11, DataBase, DataPages);
    u_core.set_extra_flushes(1'b1, 1 + robust_timing.rnd(4));

    // Swap in a model that tells SLVERR and DECERR apart, before any instruction is stepped
    callback = new(u_tlb.map, u_mem.store, model_mem);
    mem_cb = callback;
    model = new(mem_cb);

    // Reset in two segments other than the last, so the streams after them are compared
    if (with_resets) begin
      reset_segments.push_back(gen.rnd(RobustSegments - 1));
      reset_segments.push_back((reset_segments[0] + 1 + gen.rnd(RobustSegments - 2))
                               % (RobustSegments - 1));
    end

    for (int page = 0; page < 3; page++) preload_fp_page(DataBase + page * 4096, 16 << page);
    preload_edge_pages();
    in_reset = 1'b0;
    for (int segment = 0; segment < int'(RobustSegments); segment++) begin
      tb_program_t stream;
      tb_program_t check;
      bit error_access;
      int reset_point;
      string note;

      // Registers start from memory at the first segment and after each reset
      if (segment == 0 || in_reset) begin
        add_prologue(stream);
        stream.push_back(gen.set_vtype(17, 32, 0));
      end
      error_access = gen.coin(75);
      add_robust_segment(stream, error_access);
      stream = shaped(stream);
      reset_point = -1;
      foreach (reset_segments[i]) begin
        if (reset_segments[i] == segment) reset_point = 4 + int'(robust_timing.rnd(stream.size() - 8));
      end
      note = "";
      if (error_access) note = {note, ", error access first"};
      if (reset_point >= 0) note = {note, ", reset"};
      $display("  segment %0d: %0d instructions%s", segment, stream.size(), note);
      run_robust_stream(stream, in_reset, reset_point, in_reset);
      if (in_reset) begin
        u_mem.clear_error_ranges();
        continue;
      end

      // Drain, compare, then read the error record back
      drain();
      compare_registers();
      compare_memory();
      check_quiet();
      add_record_check(check);
      run_program(check);
      u_mem.clear_error_ranges();
      if (mismatches != 0) break;
    end
    $display("  %0d stray flush pulses, %0d error pages used", u_core.extra_flush_count,
             robust_error_pages);
  endtask

  task automatic run_robust_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "random_robust": test_random_robust(1'b0);
      "random_robust_reset": test_random_robust(1'b1);
      default: found = 1'b0;
    endcase
  endtask

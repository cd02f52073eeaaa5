// Element-wise memory tests, included in tb_top

  localparam longint unsigned TablePage = DataBase + 15 * 4096;

  // Write little-endian words of one width into both memories
  function automatic void preload_words(longint unsigned base, int unsigned bytes,
                                        longint unsigned values[$]);
    foreach (values[i]) begin
      for (int b = 0; b < int'(bytes); b++) preload(base + i * bytes + b, 8'(values[i] >> (8 * b)));
    end
  endfunction

  // Odd elements active in v0, using v20 as scratch
  function automatic void add_odd_mask(ref tb_program_t stream);
    stream.push_back(vid(20));
    stream.push_back(v_op("vand.vi", 20, 20, 1));
    stream.push_back(v_op("vmsne.vi", 0, 20, 0));
  endfunction

  // Run one instruction alone with the ordered-request check on its direction
  task automatic run_serial(tb_insn_t insn);
    tb_program_t single;
    single.push_back(insn);
    u_mem.set_serial_check(1'b1);
    run_program(single, 1'b0);
    u_mem.set_serial_check(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Segment traps that are never resumed
  // ---------------------------------------------------------------------------

  // The core model gives up after four traps at one place and skips the instruction, so the
  // final state shows exactly what the trapping access left behind
  task automatic test_segment_trap_hold();
    tb_program_t stream;
    longint unsigned page;
    $display("  segment loads and stores faulting in mid-segment, never resumed");
    setup_random_env();
    fix_faults = 1'b0;
    page = DataBase + 2 * 4096;
    add_prologue(stream);

    // Unit-stride, fields 3 and 6 on the faulting page
    stream.push_back(gen.set_vtype(20, 8, 0));
    stream.push_back(vle(8, 8, page - 9 * 8 - 3, 1'b0, 8));
    stream.push_back(vse(8, 16, page + 2 * 4096 - 5 * 8 - 6, 1'b0, 8));

    // Strided, fields 2 and 3 on the faulting page
    stream.push_back(gen.set_vtype(12, 32, 0));
    stream.push_back(vstrided(1'b0, 32, 4, page + 4 * 4096 - 3 * 40 - 8, 40, 1'b0, 4));
    stream.push_back(gen.set_vtype(12, 16, 0));
    stream.push_back(vstrided(1'b1, 16, 20, page + 6 * 4096 - 2 * 24 - 4, 24, 1'b0, 4));

    // Indexed, fields 5 to 7 on the faulting page, and an ordered store faulting in field 1
    stream.push_back(gen.set_vtype(12, 16, 1));
    stream.push_back(vid(24));
    stream.push_back(v_op("vsll.vi", 24, 24, 4));
    stream.push_back(gen.set_vtype(12, 8, 0));
    stream.push_back(vindexed(1'b0, 1'b0, 16, 8, page + 8 * 4096 - 6 * 16 - 5, 24, 1'b0, 8));
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vid(26));
    stream.push_back(v_op("vsll.vi", 26, 26, 6));
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(vindexed(1'b1, 1'b1, 32, 16, page + 10 * 4096 - 3 * 64 - 8, 26, 1'b0, 2));

    // Masked, the first faulting segment inactive, the next one active
    stream.push_back(gen.set_vtype(16, 16, 0));
    add_odd_mask(stream);
    stream.push_back(vle(16, 12, page + 12 * 4096 - 6 * 8 - 2, 1'b1, 4));
    add_dump(stream);
    for (int k = 0; k < 7; k++) u_tlb.set_fault((page >> PAGE_BITS) + 2 * k, 1 + k % 2);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Segment fault-only-first loads
  // ---------------------------------------------------------------------------

  task automatic test_fault_only_first_segment();
    tb_program_t stream;
    int unsigned fields[5] = '{2, 3, 5, 8, 4};
    int unsigned widths[5] = '{8, 16, 32, 8, 64};
    int unsigned segments[5] = '{1, 6, 3, 11, 2};
    $display("  segment and single fault-only-first loads trimming vl inside a segment and at it");
    setup_random_env();
    add_prologue(stream);

    // Trim at segment k, whose fields straddle the page boundary
    for (int t = 0; t < 5; t++) begin
      longint unsigned page;
      longint unsigned base;
      int unsigned bytes;
      int unsigned lmul_log2;
      page = DataBase + (2 + 2 * t) * 4096;
      bytes = widths[t] / 8;
      lmul_log2 = (fields[t] <= 4) ? 1 : 0;
      base = page - segments[t] * fields[t] * bytes - (fields[t] / 2) * bytes;
      stream.push_back(gen.set_vtype(16, widths[t], lmul_log2));
      stream.push_back(vleff(widths[t], 8, base, 1'b0, fields[t]));
      stream.push_back(csr_read(CsrVl));
      stream.push_back(v_op("vadd.vv", 24, 8, 8));
      stream.push_back(vse(widths[t], 24, DataBase + 40 * 4096 + t * 256));
    end

    // Fault in field 2 of segment 0 traps, then completes once the page is mapped
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vleff(16, 8, DataBase + 12 * 4096 - 4, 1'b0, 4));
    stream.push_back(csr_read(CsrVl));

    // Inactive segments on the faulting page, then the first active one trims
    stream.push_back(gen.set_vtype(16, 32, 0));
    add_odd_mask(stream);
    stream.push_back(vleff(32, 4, DataBase + 14 * 4096 - 4 * 8, 1'b1, 2));
    stream.push_back(csr_read(CsrVl));

    // Single-field loads at every width trimming at the page boundary
    for (int s = 0; s < 4; s++) begin
      int unsigned eew;
      int unsigned at;
      eew = 8 << s;
      at = 5 + 3 * s;
      stream.push_back(gen.set_vtype(512 / eew * 2, eew, 1));
      stream.push_back(vleff(eew, 8, DataBase + (16 + 2 * s) * 4096 - at * eew / 8));
      stream.push_back(csr_read(CsrVl));
    end

    // Resumed at vstart 3 with the fault at element 3, which trims vl to 3
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(csr_op("csrrwi", CsrVstart, 3));
    stream.push_back(vleff(32, 12, DataBase + 24 * 4096 - 12));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(csr_read(CsrVstart));
    add_dump(stream);
    for (int k = 1; k <= 12; k++) u_tlb.set_fault((DataBase >> PAGE_BITS) + 2 * k, 1 + k % 2);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Counterexamples of the element ordering model
  // ---------------------------------------------------------------------------

  // An ordered load sends element i only after element i-1's data is back
  task automatic test_model_ordered_load();
    tb_program_t stream;
    $display("  ordered indexed loads on separate pages and blocks, reordering memory");
    setup_random_env();
    u_mem.set_latency(5, 60);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 12));
    stream.push_back(v_op("vadd.vi", 16, 16, 4));
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vid(17));
    stream.push_back(v_op("vsll.vi", 17, 17, 5));
    run_program(stream, 1'b0);

    stream.delete();
    stream.push_back(gen.set_vtype(16, 32, 0));
    run_program(stream, 1'b0);
    run_serial(vindexed(1'b0, 1'b1, 32, 8, DataBase, 16));
    stream.delete();
    stream.push_back(gen.set_vtype(8, 64, 0));
    run_program(stream, 1'b0);
    run_serial(vindexed(1'b0, 1'b1, 16, 9, DataBase + 3 * 4096, 17));
    stream.delete();
    stream.push_back(gen.set_vtype(16, 16, 0));
    add_odd_mask(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    run_program(stream, 1'b0);
    run_serial(vindexed(1'b0, 1'b1, 32, 10, DataBase + 8, 16, 1'b1, 3));

    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  // An ordered store sends element i only after element i-1's write response
  task automatic test_model_ordered_store();
    tb_program_t stream;
    $display("  ordered indexed stores on separate pages, within one block and to one address");
    setup_random_env();
    u_mem.set_latency(5, 60);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 12));
    stream.push_back(vid(17));
    stream.push_back(v_op("vsll.vi", 17, 17, 2));
    stream.push_back(v_op("vand.vi", 17, 17, 12));
    run_program(stream, 1'b0);

    run_serial(vindexed(1'b1, 1'b1, 32, 8, DataBase + 64, 16));
    run_serial(vindexed(1'b1, 1'b1, 32, 9, DataBase + 13 * 4096 + 96, 17));
    stream.delete();
    stream.push_back(gen.set_vtype(16, 16, 0));
    add_odd_mask(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    run_program(stream, 1'b0);
    run_serial(vindexed(1'b1, 1'b1, 32, 10, DataBase + 1024, 16, 1'b1, 2));

    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  // Younger instructions must see the trimmed vl, so dispatch holds them behind the load
  task automatic test_model_fof_hold();
    tb_program_t stream;
    int unsigned elements[4] = '{3, 17, 40, 63};
    $display("  fault-only-first loads behind slow translation, followed at once by users of vl");
    setup_perf_env();
    u_tlb.set_latency(30);
    add_prologue(stream);
    for (int k = 0; k < 4; k++) begin
      longint unsigned page;
      page = DataBase + (4 + 2 * k) * 4096;
      stream.push_back(gen.set_vtype(64, 32, 2));
      stream.push_back(vleff(32, 8, page - 4 * elements[k]));
      stream.push_back(v_op("vadd.vv", 16, 8, 8));
      stream.push_back(vid(20));
      stream.push_back(vse(32, 16, DataBase + 40 * 4096 + k * 256));
      stream.push_back(csr_read(CsrVl));
    end
    stream.push_back(gen.set_vtype(16, 16, 1));
    stream.push_back(vleff(16, 8, DataBase + 12 * 4096 - 5 * 6, 1'b0, 3));
    stream.push_back(vse(16, 8, DataBase + 41 * 4096, 1'b0, 3));
    stream.push_back(csr_read(CsrVl));
    add_dump(stream);
    for (int k = 2; k <= 6; k++) u_tlb.set_fault((DataBase >> PAGE_BITS) + 2 * k, 1);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Order between element-wise and page accesses on shared blocks
  // ---------------------------------------------------------------------------

  task automatic test_elem_order_hold();
    tb_program_t stream;
    $display("  element-wise and page accesses meeting on the same blocks, in every order");
    setup_random_env();
    u_mem.set_latency(1, 80);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 2));
    stream.push_back(vid(17));
    stream.push_back(v_op("vrsub.vi", 17, 17, 15));
    stream.push_back(v_op("vsll.vi", 17, 17, 3));
    for (int round = 0; round < 3; round++) begin
      longint unsigned area;
      area = DataBase + (2 + 4 * round) * 4096 + round * 36;
      area = area & ~longint'(3);

      // Page store, then element loads of its bytes
      stream.push_back(v_op("vadd.vi", 8, 8, 1));
      stream.push_back(vse(32, 8, area));
      stream.push_back(vindexed(1'b0, 1'b0, 32, 9, area, 16));
      stream.push_back(vstrided(1'b0, 32, 10, area + 60, -4));

      // Element loads, then page and element stores over them
      stream.push_back(vindexed(1'b0, round[0], 32, 11, area + 1024, 17));
      stream.push_back(vse(32, 12, area + 1024));
      stream.push_back(vstrided(1'b0, 32, 13, area + 2048, 8));
      stream.push_back(vstrided(1'b1, 32, 14, area + 2048 + 4, 8));
      stream.push_back(vindexed(1'b1, 1'b0, 32, 15, area + 2048, 16));

      // Element stores, then page and element loads of the same bytes
      stream.push_back(v_op("vxor.vv", 18, 8, 9));
      stream.push_back(vindexed(1'b1, round[1], 32, 18, area + 3072, 17));
      stream.push_back(vle(32, 19, area + 3072));
      stream.push_back(vstrided(1'b1, 32, 19, area + 3072 + 64, 0));
      stream.push_back(vstrided(1'b0, 32, 21, area + 3072, 4));
      stream.push_back(vindexed(1'b0, 1'b0, 32, 22, area + 3072 + 64, 16));

      // Two element stores to the same addresses, the younger must win
      stream.push_back(vindexed(1'b1, 1'b0, 32, 23, area + 4096, 16));
      stream.push_back(vstrided(1'b1, 32, 9, area + 4096 + 60, -4));
      stream.push_back(vle(32, 23, area + 4096));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Precise traps of strided and indexed accesses
  // ---------------------------------------------------------------------------

  task automatic test_elem_traps();
    tb_program_t stream;
    longint unsigned fault_page[6];
    longint unsigned masked_base;
    $display("  page and access faults at chosen elements, misaligned elements, masked-off faults");
    setup_random_env();
    for (int k = 0; k < 6; k++) fault_page[k] = DataBase + (2 + 2 * k) * 4096;
    masked_base = DataBase + 32 * 4096;

    // Index tables, one per case
    preload_words(TablePage, 2, '{0, 16, 32, 4096 - 200, 48, 64, 80, 96, 112, 128, 200, 4096 - 400});
    preload_words(TablePage + 64, 1, '{0, 1, 2, 7, 3, 4, 5, 6});
    preload_words(TablePage + 128, 4, '{0, 8, 16, 24, 36, 40, 4096, 56});
    preload_words(TablePage + 192, 4, '{0, 8, 4096, 24, 32, 44, 48, 56});
    preload_words(TablePage + 256, 2, '{0, 4, 8, 12, 18, 20, 24, 28});
    add_prologue(stream);

    // Strided load, page fault at element 7, resumed
    stream.push_back(gen.set_vtype(24, 32, 1));
    stream.push_back(vstrided(1'b0, 32, 8, fault_page[0] - 7 * 44, 44));

    // Strided store, store-only access fault at element 5
    stream.push_back(gen.set_vtype(12, 64, 1));
    stream.push_back(vstrided(1'b1, 64, 10, fault_page[1] - 5 * 72 + 8, 72));

    // Indexed load, page fault at element 3 among elements on the page before
    stream.push_back(gen.set_vtype(12, 32, 1));
    stream.push_back(vle(16, 24, TablePage));
    stream.push_back(vindexed(1'b0, 1'b0, 16, 12, fault_page[2] - 4096 + 200, 24));

    // Ordered indexed store at e8, page fault at element 3
    stream.push_back(gen.set_vtype(8, 8, 0));
    stream.push_back(vle(8, 25, TablePage + 64));
    stream.push_back(vindexed(1'b1, 1'b1, 8, 14, fault_page[3] - 7, 25));

    // Misaligned element 4 ahead of a page fault at element 6, never resumed
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(vle(32, 26, TablePage + 128));
    stream.push_back(vindexed(1'b0, 1'b0, 32, 15, fault_page[4] - 4096, 26));

    // Page fault at element 2 ahead of a misaligned element 5, resumed into the misaligned one
    stream.push_back(vle(32, 27, TablePage + 192));
    stream.push_back(vindexed(1'b0, 1'b0, 32, 16, fault_page[5] - 4096, 27));

    // Misaligned element 4 of an unordered store at e32
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vle(16, 28, TablePage + 256));
    stream.push_back(vindexed(1'b1, 1'b0, 16, 17, DataBase + 13 * 4096, 28));
    stream.push_back(vstrided(1'b1, 32, 18, DataBase + 13 * 4096 + 512, 6));

    // Masked-off elements on a faulting page, and masked-off misaligned elements
    stream.push_back(gen.set_vtype(16, 32, 0));
    add_odd_mask(stream);
    stream.push_back(vstrided(1'b0, 32, 19, masked_base - 4, 4096 + 4, 1'b1));
    stream.push_back(v_op("vmseq.vi", 0, 20, 0));
    stream.push_back(vstrided(1'b0, 32, 21, DataBase + 14 * 4096, 6, 1'b1));
    stream.push_back(vstrided(1'b1, 32, 21, DataBase + 14 * 4096 + 512, 6, 1'b1));
    add_dump(stream);
    u_tlb.set_fault(fault_page[0] >> PAGE_BITS, 1);
    u_tlb.set_fault(fault_page[1] >> PAGE_BITS, 2, 1'b1);
    u_tlb.set_fault(fault_page[2] >> PAGE_BITS, 1);
    u_tlb.set_fault(fault_page[3] >> PAGE_BITS, 1);
    u_tlb.set_fault(fault_page[4] >> PAGE_BITS, 1);
    u_tlb.set_fault(fault_page[5] >> PAGE_BITS, 2);
    u_tlb.set_fault((masked_base >> PAGE_BITS) - 1, 1);
    for (int k = 1; k < 8; k++) u_tlb.set_fault((masked_base >> PAGE_BITS) + 2 * k, 1);
    run_program(stream);
  endtask

  // The walker builds base + vstart * stride bit by bit, so resume at a vstart with many bits set
  task automatic test_strided_resume_far();
    tb_program_t stream;
    $display("  vlse8.v and vsse8.v at m8 with a stride of -3, faulting at element 400 and resumed");
    setup_random_env();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(512, 8, 3));
    stream.push_back(vstrided(1'b0, 8, 24, DataBase + 40 * 4096 + 1199, -3));
    stream.push_back(vstrided(1'b1, 8, 24, DataBase + 44 * 4096 + 1199, -3));
    add_dump(stream);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 39, 1);
    u_tlb.set_fault((DataBase >> PAGE_BITS) + 43, 2, 1'b1);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Sixteen index groups per access, the size of the index buffer
  // ---------------------------------------------------------------------------

  task automatic test_index_buffer_full();
    tb_program_t stream;
    $display("  indexed accesses at e8 with 64-bit indices, sixteen index groups each, back to back");
    setup_random_env();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 64, 3));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 6));
    stream.push_back(gen.set_vtype(64, 8, 0));
    for (int round = 0; round < 2; round++) begin
      longint unsigned area;
      area = DataBase + (2 + 2 * round) * 4096;
      stream.push_back(vindexed(1'b1, 1'b0, 64, 8, area, 16));
      stream.push_back(vindexed(1'b1, 1'b1, 64, 9, area + 1, 16));
      stream.push_back(vindexed(1'b0, 1'b0, 64, 10, area, 16));
      stream.push_back(vindexed(1'b0, 1'b1, 64, 11, area + 1, 16));
      stream.push_back(v_op("vadd.vv", 8, 10, 11));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Access shapes and faults of the element-wise cover points
  // ---------------------------------------------------------------------------

  // Indexed accesses run in four kinds (unordered and ordered, load and store), rotated over the
  // data SEW so that every index EEW meets every kind and every SEW
  task automatic test_elem_shapes();
    tb_program_t stream;
    int unsigned area;
    $display("  strided, indexed and segment accesses over every EEW, SEW, field count and mode");
    setup_random_env();
    add_prologue(stream);
    area = 0;

    // Strided at every EEW, with positive, negative and zero strides
    for (int w = 0; w < 4; w++) begin
      int unsigned eew;
      eew = 8 << w;
      stream.push_back(gen.set_vtype(8, eew, 0));
      stream.push_back(vstrided(1'b0, eew, 8, DataBase + 2 * 4096 + area * 256, 24));
      stream.push_back(vstrided(1'b1, eew, 9, DataBase + 2 * 4096 + area * 256 + 8, 24));
      area++;
    end
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vstrided(1'b0, 32, 10, DataBase + 2 * 4096 + area * 256 + 96, -12));
    stream.push_back(vstrided(1'b1, 32, 11, DataBase + 2 * 4096 + area * 256 + 200, -12));
    stream.push_back(vstrided(1'b0, 32, 12, DataBase + 2 * 4096 + area * 256 + 100, 0));
    stream.push_back(v_mv("vmv.v.i", 13, -5));
    stream.push_back(vstrided(1'b1, 32, 13, DataBase + 2 * 4096 + area * 256 + 220, 0));
    area++;

    // Indexed at every index EEW and data SEW, offsets 16 * i in v24
    for (int k = 0; k < 4; k++) begin
      int unsigned index_eew;
      index_eew = 8 << k;
      stream.push_back(gen.set_vtype(8, index_eew, 0));
      stream.push_back(vid(24));
      stream.push_back(v_op("vsll.vi", 24, 24, 4));
      for (int j = 0; j < 4; j++) begin
        int unsigned kind;
        kind = (k + j) % 4;
        stream.push_back(gen.set_vtype(8, 8 << j, 0));
        stream.push_back(vindexed(kind[0], kind[1], index_eew, 8 + kind,
                                  DataBase + 4 * 4096 + area * 256, 24));
        area++;
      end
    end

    // Segments of two to eight fields in each mode, loads and stores, offsets 32 * i in v24
    stream.push_back(gen.set_vtype(4, 16, 0));
    stream.push_back(vid(24));
    stream.push_back(v_op("vsll.vi", 24, 24, 5));
    for (int fields = 2; fields <= 8; fields++) begin
      longint unsigned base;
      base = DataBase + 6 * 4096 + (fields - 2) * 512;
      stream.push_back(vle(16, 8, base, 1'b0, fields));
      stream.push_back(vse(16, 8, base + 256, 1'b0, fields));
      stream.push_back(vstrided(1'b0, 16, 8, base + 2, 32, 1'b0, fields));
      stream.push_back(vstrided(1'b1, 16, 8, base + 258, 32, 1'b0, fields));
      stream.push_back(vindexed(1'b0, fields % 2 == 1, 16, 8, base + 4, 24, 1'b0, fields));
      stream.push_back(vindexed(1'b1, fields % 2 == 0, 16, 8, base + 260, 24, 1'b0, fields));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // Faults, misaligned elements, trims and error responses of element-wise accesses. Every
  // page fault and access fault is mapped by the testbench at the trap, so the core model resumes
  task automatic test_elem_faults();
    tb_program_t stream;
    longint unsigned page[6];
    longint unsigned block;
    $display("  segment faults past field 0, misaligned elements, segment trim, AXI errors");
    setup_random_env();
    for (int k = 0; k < 6; k++) page[k] = DataBase + (2 + 2 * k) * 4096;
    preload_words(TablePage, 4, '{0, 8, 16, 26, 32, 40, 48, 56});
    preload_words(TablePage + 64, 2, '{0, 2, 4, 7, 8, 10, 12, 14});
    add_prologue(stream);

    // Unit-stride segment, field 2 of segment 3 on the faulting page
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vle(16, 8, page[0] - 3 * 8 - 4, 1'b0, 4));

    // Strided segment, field 1 of segment 5
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vstrided(1'b0, 32, 12, page[1] - 5 * 40 - 4, 40, 1'b0, 3));

    // Indexed segment, field 1 of segment 4, offsets 64 * i at EEW 16
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vid(24));
    stream.push_back(v_op("vsll.vi", 24, 24, 6));
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vindexed(1'b0, 1'b0, 16, 16, page[2] - 4 * 64 - 4, 24, 1'b0, 3));

    // Segment store, store-only access fault in field 1 of segment 2
    stream.push_back(gen.set_vtype(4, 64, 0));
    stream.push_back(vse(64, 20, page[3] - 2 * 16 - 8, 1'b0, 2));

    // Segment fault-only-first load trimmed at segment 4, whose field 1 faults
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vleff(16, 8, page[4] - 4 * 6 - 2, 1'b0, 3));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(v_op("vadd.vv", 12, 8, 9));

    // Misaligned elements, each skipped after its trap
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vstrided(1'b0, 32, 13, DataBase + 20 * 4096, 6));
    stream.push_back(vle(32, 25, TablePage));
    stream.push_back(vindexed(1'b0, 1'b0, 32, 14, DataBase + 20 * 4096 + 512, 25));
    stream.push_back(gen.set_vtype(8, 16, 0));
    stream.push_back(vstrided(1'b1, 16, 15, DataBase + 20 * 4096 + 1024, 3));
    stream.push_back(vle(16, 26, TablePage + 64));
    stream.push_back(vindexed(1'b1, 1'b1, 16, 17, DataBase + 20 * 4096 + 1536, 26));

    // Masked-off elements on faulting pages, element i on page 22 + i or 30 + i
    stream.push_back(gen.set_vtype(8, 32, 0));
    add_odd_mask(stream);
    stream.push_back(vstrided(1'b0, 32, 18, DataBase + 22 * 4096 + 64, 4096, 1'b1));
    stream.push_back(vstrided(1'b1, 32, 19, DataBase + 30 * 4096 + 64, 4096, 1'b1));
    stream.push_back(vstrided(1'b0, 32, 21, DataBase + 30 * 4096 + 64, 4096, 1'b1, 2));
    for (int k = 0; k < 8; k += 2) begin
      u_tlb.set_fault((DataBase >> PAGE_BITS) + 22 + k, 1);
      u_tlb.set_fault((DataBase >> PAGE_BITS) + 30 + k, 1);
    end
    u_tlb.set_fault(page[0] >> PAGE_BITS, 1);
    u_tlb.set_fault(page[1] >> PAGE_BITS, 2);
    u_tlb.set_fault(page[2] >> PAGE_BITS, 1);
    u_tlb.set_fault(page[3] >> PAGE_BITS, 2, 1'b1);
    u_tlb.set_fault(page[4] >> PAGE_BITS, 1);
    run_program(stream, 1'b0);

    // Error beat on element 3 of a strided load, drained before the store so the record is in
    // program order
    stream.delete();
    void'(u_tlb.map.translate(DataBase + 40 * 4096 + 3 * 64, 1'b0, block));
    u_mem.add_error_range(block, block + 31, AXI_RESP_SLVERR);
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(vstrided(1'b0, 64, 22, DataBase + 40 * 4096, 64));
    run_program(stream, 1'b0);

    // Error response to element 5 of an unordered indexed store, offsets 32 * i
    stream.delete();
    void'(u_tlb.map.translate(DataBase + 41 * 4096 + 5 * 32, 1'b1, block));
    u_mem.add_error_range(block, block + 31, AXI_RESP_DECERR);
    stream.push_back(gen.set_vtype(8, 32, 0));
    stream.push_back(vid(27));
    stream.push_back(v_op("vsll.vi", 27, 27, 5));
    stream.push_back(vindexed(1'b1, 1'b0, 32, 23, DataBase + 41 * 4096, 27));
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Page crossings and full translation queues
  // ---------------------------------------------------------------------------

  // W is held off nine cycles in ten, so the store often reaches its faulting page while no beat
  // of its clean part is taken. The shortest clean parts are one beat, done before the fault.
  task automatic test_store_page_skip();
    tb_program_t stream;
    int unsigned clean[8] = '{8, 40, 96, 224, 16, 64, 128, 32};
    $display("  unit-stride stores running from a clean page into a faulting one, W held off");
    setup_random_env();
    u_mem.set_backpressure(20, 20, 90, 20, 20);
    u_tlb.set_latency(8);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 32, 2));
    for (int k = 0; k < 8; k++) begin
      longint unsigned page;
      page = DataBase + (2 + 2 * k) * 4096;
      stream.push_back(vse(32, 8 + 4 * (k % 4), page - clean[k]));
      u_tlb.set_fault(page >> PAGE_BITS, 1 + k % 2, k % 4 == 3);
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // Hold W until the store's faulting lookup has been answered and its clean part has gone out
  // on AW, then for a few cycles more, so its skip record is taken while no beat of it has left.
  // A store that never reaches its fault releases W after the wait limit instead of hanging.
  localparam int unsigned SkipWaitCycles = 5000;
  localparam int unsigned SkipHoldCycles = 40;

  task automatic hold_w_past_fault(string label, int unsigned faults, int unsigned writes,
                                   bit required);
    longint unsigned start;
    longint unsigned fault_base;
    longint unsigned write_base;
    longint unsigned beat_base;
    longint unsigned fault_cycle;
    bit reached;
    start = cycle;
    fault_base = u_tlb.fault_count;
    write_base = u_mem.write_count;
    beat_base = u_mem.w_beat_count;

    // Wait for the faulting lookups, then for the clean parts on AW
    while (u_tlb.fault_count < fault_base + faults && cycle - start < SkipWaitCycles) begin
      @(negedge clk);
    end
    reached = u_tlb.fault_count >= fault_base + faults;
    fault_cycle = cycle - start;
    while (u_mem.write_count < write_base + writes && cycle - start < SkipWaitCycles) begin
      @(negedge clk);
    end
    repeat (SkipHoldCycles) @(negedge clk);

    // Release W
    $display("  %s: %0d of %0d faults looked up by cycle %0d, %0d AW and %0d W by cycle %0d",
             label, u_tlb.fault_count - fault_base, faults, fault_cycle,
             u_mem.write_count - write_base, u_mem.w_beat_count - beat_base, cycle - start);
    if (required && !reached) begin
      mismatch($sformatf("%s: faulting lookup not answered while W was held", label));
    end
    u_mem.set_backpressure(20, 20, 20, 20, 20);
  endtask

  // Active elements i < active in v0, only the odd ones if asked, with v24 onwards as scratch
  function automatic void add_low_mask(ref tb_program_t stream, input int unsigned active,
                                       input bit odd);
    stream.push_back(vid(24));
    if (odd) begin
      stream.push_back(v_op("vand.vi", 24, 24, 1));
      stream.push_back(v_op("vmsne.vi", 1, 24, 0));
      stream.push_back(vid(24));
      stream.push_back(v_op("vmsltu.vx", 2, 24, active));
      stream.push_back(v_op("vmand.mm", 0, 1, 2));
    end else begin
      stream.push_back(v_op("vmsltu.vx", 0, 24, active));
    end
  endfunction

  // Masked unit-stride stores that start a few bytes before a faulting page and have no active
  // element on it, so the page becomes a skip record and the store completes without a trap
  task automatic test_store_page_skip_held();
    tb_program_t stream;
    int unsigned sews[6] = '{32, 32, 64, 16, 8, 32};
    int lmuls[6] = '{2, 2, 3, 2, 2, 1};
    int unsigned leads[6] = '{8, 40, 96, 224, 5, 120};
    int unsigned queued_leads[4] = '{16, 64, 160, 32};
    $display("  masked vse with its faulting page inactive, W held until the fault is looked up");
    setup_random_env();
    add_prologue(stream);
    run_program(stream, 1'b0);

    // Run each store alone
    for (int k = 0; k < 6; k++) begin
      longint unsigned page;
      int unsigned vl;
      string label;
      page = DataBase + (64 + 2 * k) * 4096;
      vl = 512 * (1 << lmuls[k]) / sews[k];
      label = $sformatf("store %0d, e%0d vl %0d, %0d bytes before the fault", k, sews[k], vl,
                        leads[k]);
      stream.delete();
      stream.push_back(gen.set_vtype(vl, sews[k], lmuls[k]));
      add_low_mask(stream, leads[k] * 8 / sews[k], k % 2 == 1);
      stream.push_back(vse(sews[k], 8, page - leads[k], 1'b1));
      u_tlb.set_fault(page >> PAGE_BITS, 1 + k % 2, k == 5);
      u_mem.set_backpressure(20, 20, 100, 20, 20);
      fork
        hold_w_past_fault(label, 1, 1, 1'b1);
        run_program(stream, 1'b0);
      join
    end

    // Queue four stores behind one another, W held until they have all looked up their faults
    stream.delete();
    stream.push_back(gen.set_vtype(64, 32, 2));
    add_low_mask(stream, 4, 1'b0);
    for (int k = 0; k < 4; k++) begin
      longint unsigned page;
      page = DataBase + (80 + 2 * k) * 4096;
      stream.push_back(vse(32, 8 + 4 * k, page - queued_leads[k], 1'b1));
      u_tlb.set_fault(page >> PAGE_BITS, 1 + k % 2, k == 3);
    end
    u_mem.set_backpressure(20, 20, 100, 20, 20);
    fork
      hold_w_past_fault("four queued stores", 4, 4, 1'b0);
      run_program(stream, 1'b0);
    join

    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  // Each strided access puts its sixteen elements on sixteen pages behind an 8-cycle TLB, so
  // the access behind it, which needs no lookup, finds the translation queue full
  task automatic test_xlate_queue_full();
    tb_program_t stream;
    $display("  accesses without a lookup right behind strided accesses over sixteen pages");
    setup_perf_env();
    u_tlb.set_latency(8);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(16, 32, 0));
    for (int k = 0; k < 4; k++) begin
      longint unsigned spread;
      spread = DataBase + k * 64;

      // Misaligned base, trapping at element 0
      stream.push_back(vstrided(1'b0, 32, 8 + k, spread, 4096 + 4 * k));
      stream.push_back(vle(32, 12 + k, DataBase + 40 * 4096 + k * 256 + 2));

      // Store behind a strided store, then a load started past vl
      stream.push_back(vstrided(1'b1, 32, 16 + k, spread + 2048, 4096 + 4 * k));
      stream.push_back(vse(32, 20 + k, DataBase + 44 * 4096 + k * 256 + 1));
      stream.push_back(vstrided(1'b0, 32, 24 + k, spread + 1024, 4096 - 4 * k));
      stream.push_back(csr_op("csrrwi", CsrVstart, 20));
      stream.push_back(vle(32, 28 + k, DataBase + 48 * 4096 + k * 256));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic run_elem_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "segment_trap_hold": test_segment_trap_hold();
      "fault_only_first_segment": test_fault_only_first_segment();
      "model_ordered_load": test_model_ordered_load();
      "model_ordered_store": test_model_ordered_store();
      "model_fof_hold": test_model_fof_hold();
      "elem_order_hold": test_elem_order_hold();
      "elem_traps": test_elem_traps();
      "index_buffer_full": test_index_buffer_full();
      "strided_resume_far": test_strided_resume_far();
      "elem_shapes": test_elem_shapes();
      "elem_faults": test_elem_faults();
      "store_page_skip": test_store_page_skip();
      "store_page_skip_held": test_store_page_skip_held();
      "xlate_queue_full": test_xlate_queue_full();
      default: found = 1'b0;
    endcase
  endtask

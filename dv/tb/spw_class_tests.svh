// Tests of the divide, conversion, multiply, permute, reduction and memory classes

  // Fill a page with FP values of one width, heavy in subnormals and NaNs
  function automatic void preload_edge_page(longint unsigned base, int unsigned sew);
    for (int i = 0; i < 4096 / (sew / 8); i++) begin
      logic [63:0] value;
      logic [63:0] fraction;
      int unsigned exp_w;
      int unsigned man_w;
      exp_w = (sew == 16) ? 5 : (sew == 32) ? 8 : 11;
      man_w = sew - 1 - exp_w;
      fraction = gen.rnd64() & ((64'd1 << man_w) - 1);
      case (gen.rnd(8))
        0, 1, 2: value = fraction;
        3: value = ((64'd1 << exp_w) - 1) << man_w | (fraction | 64'd1);
        4: value = ((64'd1 << exp_w) - 1) << man_w | (64'd1 << (man_w - 1)) | fraction;
        default: value = gen.fp_special(sew);
      endcase
      if (gen.coin(50)) value[sew-1] = 1'b1;
      for (int b = 0; b < sew / 8; b++) preload(base + i * (sew / 8) + b, value[b*8+:8]);
    end
  endfunction

  // Load eight registers at each FP width from the edge pages
  function automatic void add_edge_loads(ref tb_program_t stream);
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      sew = 16 << page;
      stream.push_back(gen.set_vtype(512 / sew * 8, sew, 3));
      stream.push_back(vle(sew, 8 * page + 8, DataBase + page * 4096));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random streams of the new classes
  // ---------------------------------------------------------------------------

  task automatic test_random_class(string kind);
    tb_program_t stream;
    setup_random_env();
    add_prologue(stream);
    case (kind)
      "fdiv": begin
        $display("  random divide, square root, conversion and estimate stream on edge operands");
        for (int page = 0; page < 3; page++) preload_edge_page(DataBase + page * 4096, 16 << page);
        add_edge_loads(stream);
        stream.push_back(gen.set_vtype(21, 32, 0));
      end
      "intmul": begin
        $display("  random multiply, divide and fixed-point stream with edge operands and vxrm");
        stream.push_back(gen.set_vtype(23, 16, 1));
      end
      "permute": begin
        $display("  random slide, gather, compress, mask and reduction stream with chains");
        for (int page = 0; page < 3; page++) preload_fp_page(DataBase + page * 4096, 16 << page);
        add_edge_loads(stream);
        stream.push_back(gen.set_vtype(37, 8, 1));
      end
      default: begin
        $display("  random strided, indexed, segment and fault-only-first stream with faults");
        add_random_faults(3, 2);
        stream.push_back(gen.set_vtype(19, 32, 0));
      end
    endcase
    // Clear vstart before each checkpoint, because a whole-register store would skip the bytes below it
    for (int chunk = 0; chunk < 3; chunk++) begin
      gen.add_random_class(stream, kind, 100);
      stream.push_back(csr_op("csrrwi", CsrVstart, 0));
      add_dump(stream);
    end
    run_program(stream);
  endtask

  // Random stream of one class whose configuration changes all keep one corner shape
  task automatic test_random_corner(string kind);
    tb_program_t stream;
    setup_random_env();
    add_prologue(stream);
    case (kind)
      "intmul": begin
        $display("  random multiply, divide and fixed-point stream at SEW 64, LMUL 1 to 8");
        gen.held_sew = 64;
        gen.lmul_floor = 0;
        stream.push_back(gen.set_vtype(13, 64, 1));
      end
      default: begin
        $display("  random slide, gather, compress, mask and reduction stream at SEW 8, LMUL 1/8");
        gen.held_sew = 8;
        gen.lmul_floor = -3;
        gen.lmul_ceiling = -3;
        stream.push_back(gen.set_vtype(7, 8, -3));
      end
    endcase

    // Draw three chunks, each ending in a checkpoint
    for (int chunk = 0; chunk < 3; chunk++) begin
      gen.add_random_class(stream, kind, 100);
      stream.push_back(csr_op("csrrwi", CsrVstart, 0));
      add_dump(stream);
    end
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Flags and saturation ordering
  // ---------------------------------------------------------------------------

  task automatic test_dr05_vfdiv();
    tb_program_t stream;
    $display("  vfdiv by zero, then csrwi fflags 0 and csrr fflags: the late DZ must land first");
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 64, 3));
    stream.push_back(v_mv("vfmv.v.f", 8, 64'h3ff0_0000_0000_0000));
    stream.push_back(v_mv("vmv.v.i", 16, 0));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(v_op("vfdiv.vv", 24, 8, 16));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(v_op("vfdiv.vv", 24, 8, 16));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(v_op("vfdiv.vf", 0, 8, 64'h0));
    stream.push_back(csr_read(CsrFcsr));
    stream.push_back(csr_op("csrrci", CsrFflags, 8));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(v_mv("vfmv.v.f", 1, box16(16'hbc00)));
    stream.push_back(vfunary("vfsqrt.v", 2, 1));
    stream.push_back(csr_op("csrrw", CsrFcsr, 64'h0));
    stream.push_back(csr_read(CsrFflags));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_vxsat_order();
    tb_program_t stream;
    $display("  saturating adds, then csrr vxsat, csrwi vxsat 0 and csrr vxsat");
    add_prologue(stream);
    for (int s = 0; s < 4; s++) begin
      int unsigned sew;
      sew = 8 << s;
      stream.push_back(gen.set_vtype(512 / sew * 8, sew, 3));
      stream.push_back(v_mv("vmv.v.x", 8, (64'd1 << (sew - 1)) - 1));
      stream.push_back(v_op("vsadd.vi", 16, 8, 1));
      stream.push_back(csr_read(CsrVxsat));
      stream.push_back(csr_op("csrrwi", CsrVxsat, 0));
      stream.push_back(csr_read(CsrVxsat));
      stream.push_back(v_op("vssubu.vx", 24, 16, 64'hffff_ffff_ffff_ffff));
      stream.push_back(csr_op("csrrwi", CsrVxsat, 0));
      stream.push_back(csr_read(CsrVcsr));
      stream.push_back(v_op("vsmul.vv", 24, 8, 8, 1'b1));
      stream.push_back(csr_read(CsrVxsat));
      if (sew < 64) begin
        stream.push_back(gen.set_vtype(512 / sew, sew, 0));
        stream.push_back(v_op("vnclip.wi", 4, 8, 0));
        stream.push_back(csr_read(CsrVxsat));
      end
    end
    stream.push_back(gen.set_vtype(29, 32, 0));
    stream.push_back(csr_op("csrrwi", CsrVxrm, 3));
    stream.push_back(v_op("vaadd.vv", 12, 8, 16));
    stream.push_back(csr_read(CsrVcsr));
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Operand corner cases
  // ---------------------------------------------------------------------------

  task automatic test_subnormal_formats();
    tb_program_t stream;
    $display("  subnormal operands in every format, including FP16 subnormals widened");
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      sew = 16 << page;
      for (int i = 0; i < 4096 / (sew / 8); i++) begin
        logic [63:0] value;
        value = gen.rnd64() & ((64'd1 << (sew == 16 ? 10 : sew == 32 ? 23 : 52)) - 1);
        if (gen.coin(10)) value = gen.fp_special(sew);
        if (gen.coin(50)) value[sew-1] = 1'b1;
        for (int b = 0; b < sew / 8; b++) preload(DataBase + page * 4096 + i * (sew / 8) + b, value[b*8+:8]);
      end
    end
    add_prologue(stream);
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      sew = 16 << page;
      stream.push_back(gen.set_vtype(512 / sew * 2, sew, 1));
      stream.push_back(vle(sew, 8, DataBase + page * 4096));
      stream.push_back(vle(sew, 10, DataBase + page * 4096 + 256));
      for (int mode = 0; mode < 5; mode++) begin
        stream.push_back(csr_op("csrrwi", CsrFrm, mode));
        stream.push_back(csr_op("csrrwi", CsrFflags, 0));
        stream.push_back(v_op("vfadd.vv", 12, 8, 10));
        stream.push_back(v_op("vfmul.vv", 14, 8, 10));
        stream.push_back(v_op("vfdiv.vv", 16, 8, 10));
        stream.push_back(vfunary("vfsqrt.v", 18, 10));
        stream.push_back(vfunary("vfrec7.v", 20, 8));
        stream.push_back(vfunary("vfrsqrt7.v", 22, 8));
        stream.push_back(vfunary("vfcvt.x.f.v", 2, 8));
        stream.push_back(csr_read(CsrFflags));
        if (sew < 64) begin
          stream.push_back(vfunary("vfwcvt.f.f.v", 24, 8));
          stream.push_back(csr_read(CsrFflags));
        end
        if (sew > 16) begin
          stream.push_back(gen.set_vtype(512 / sew * 2, sew / 2, 0));
          stream.push_back(vfunary("vfncvt.f.f.w", 4, 8));
          stream.push_back(vfunary("vfncvt.rod.f.f.w", 5, 10));
          stream.push_back(csr_read(CsrFflags));
          stream.push_back(gen.set_vtype(512 / sew * 2, sew, 1));
        end
      end
    end
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_int_div_edges();
    tb_program_t stream;
    $display("  divide by zero and signed overflow at every SEW, in every form");
    add_prologue(stream);
    for (int s = 0; s < 4; s++) begin
      int unsigned sew;
      logic [63:0] most_negative;
      sew = 8 << s;
      most_negative = 64'd1 << (sew - 1);
      stream.push_back(gen.set_vtype(512 / sew * 2 - 3, sew, 1));
      stream.push_back(v_mv("vmv.v.x", 8, most_negative));
      stream.push_back(v_mv("vmv.v.i", 10, -1));
      stream.push_back(v_mv("vmv.v.i", 12, 0));
      stream.push_back(v_op("vdiv.vv", 14, 8, 10));
      stream.push_back(v_op("vrem.vv", 16, 8, 10));
      stream.push_back(v_op("vdiv.vv", 18, 8, 12));
      stream.push_back(v_op("vdivu.vv", 20, 8, 12));
      stream.push_back(v_op("vrem.vv", 22, 8, 12));
      stream.push_back(v_op("vremu.vv", 24, 8, 12));
      stream.push_back(v_op("vdiv.vx", 26, 8, -1));
      stream.push_back(v_op("vremu.vx", 28, 10, 0));
      stream.push_back(v_op("vdivu.vx", 30, 10, 0, 1'b1));
      stream.push_back(v_op("vmulh.vv", 2, 8, 8));
      stream.push_back(v_op("vsmul.vv", 4, 8, 8));
      stream.push_back(csr_read(CsrVxsat));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_vfredosum_nan();
    tb_program_t stream;
    $display("  vfredosum with NaNs at random positions and vl not a multiple of four");
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      sew = 16 << page;
      for (int i = 0; i < 4096 / (sew / 8); i++) begin
        logic [63:0] value;
        value = gen.coin(6) ? gen.fp_special(sew) : gen.rnd64() & ((64'd1 << (sew - 2)) - 1);
        if (gen.coin(4)) begin
          value = (sew == 16) ? 64'h7e00 : (sew == 32) ? 64'h7fc0_0000 : 64'h7ff8_0000_0000_0000;
          if (gen.coin(40)) value = (sew == 16) ? 64'h7d01 : (sew == 32) ? 64'h7fa0_0001
                                                                          : 64'h7ff4_0000_0000_0001;
        end
        for (int b = 0; b < sew / 8; b++) preload(DataBase + page * 4096 + i * (sew / 8) + b, value[b*8+:8]);
      end
    end
    add_prologue(stream);
    for (int page = 0; page < 3; page++) begin
      int unsigned sew;
      int unsigned lengths[3];
      sew = 16 << page;
      lengths = '{13, 4 * gen.rnd(10) + 1 + gen.rnd(3), 512 / sew * 4 - 1};
      foreach (lengths[k]) begin
        stream.push_back(gen.set_vtype(lengths[k], sew, 2));
        stream.push_back(vle(sew, 8, DataBase + page * 4096 + k * 512));
        stream.push_back(csr_op("csrrwi", CsrFflags, 0));
        stream.push_back(csr_op("csrrwi", CsrFrm, k + page));
        stream.push_back(v_op("vfredosum.vs", 1, 8, 12));
        stream.push_back(csr_read(CsrFflags));
        stream.push_back(v_op("vfredosum.vs", 2, 8, 1, 1'b1));
        stream.push_back(v_op("vfredusum.vs", 3, 8, 12));
        if (sew < 64) stream.push_back(v_op("vfwredosum.vs", 4, 8, 12));
        stream.push_back(csr_read(CsrFflags));
      end
    end
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_vrgather_past_vlmax();
    tb_program_t stream;
    $display("  vrgather and vrgatherei16 with indices at and past VLMAX");
    add_prologue(stream);
    for (int lmul_log2 = 0; lmul_log2 <= 3; lmul_log2 += 3) begin
      for (int s = 0; s < 4; s++) begin
        int unsigned sew;
        int unsigned vlmax;
        sew = 8 << s;
        vlmax = gen.vlmax_of(sew, lmul_log2);
        stream.push_back(gen.set_vtype(vlmax, sew, lmul_log2));
        stream.push_back(vid(16));
        stream.push_back(v_op("vadd.vx", 16, 16, vlmax - 5));
        stream.push_back(v_op("vrgather.vv", 8, 24, 16));
        stream.push_back(v_op("vrgather.vx", 0, 24, vlmax));
        stream.push_back(v_op("vrgather.vx", 8, 24, vlmax - 1, 1'b1));
        stream.push_back(v_op("vrgather.vx", 8, 24, 64'h8000_0000_0000_0000));
        if (lmul_log2 == 0) stream.push_back(v_op("vrgather.vi", 9, 24, 31));
        if (sew <= 16 && lmul_log2 == 0) begin
          stream.push_back(gen.set_vtype(vlmax, 16, sew == 8 ? 1 : 0));
          stream.push_back(vid(2));
          stream.push_back(v_op("vadd.vx", 2, 2, vlmax - 7));
          stream.push_back(gen.set_vtype(vlmax, sew, 0));
          stream.push_back(v_op("vrgatherei16.vv", 12, 24, 2));
        end
      end
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Memory corner cases
  // ---------------------------------------------------------------------------

  task automatic test_segment_resume();
    tb_program_t stream;
    longint unsigned page;
    $display("  nf=8 unit-stride, strided and indexed segment loads and a store faulting in mid-segment, resumed");
    page = DataBase + 5 * 4096;
    add_prologue(stream);
    stream.push_back(gen.set_vtype(20, 8, 0));
    stream.push_back(vle(8, 8, page - 9 * 8 - 3, 1'b0, 8));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vle(32, 16, page + 4096 - 5 * 32 - 12, 1'b0, 8));
    stream.push_back(vid(24));
    stream.push_back(v_op("vand.vi", 24, 24, 3));
    stream.push_back(v_op("vmsne.vi", 0, 24, 1));
    stream.push_back(vle(32, 16, page + 2 * 4096 - 3 * 32 - 20, 1'b1, 8));
    stream.push_back(gen.set_vtype(12, 16, 0));
    stream.push_back(vstrided(1'b0, 16, 8, page + 3 * 4096 - 7 * 40 - 6, 40, 1'b0, 8));
    stream.push_back(vse(16, 8, page + 4 * 4096 - 6 * 16 - 2, 1'b0, 8));

    // Indexed and negative-stride nf=8 segment loads faulting in mid-segment
    stream.push_back(gen.set_vtype(12, 16, 1));
    stream.push_back(vid(24));
    stream.push_back(v_op("vsll.vi", 24, 24, 4));
    stream.push_back(gen.set_vtype(12, 8, 0));
    stream.push_back(vindexed(1'b0, 1'b0, 16, 8, page + 5 * 4096 - 7 * 16 - 5, 24, 1'b0, 8));
    stream.push_back(vstrided(1'b0, 8, 16, page + 7 * 4096 + 98, -4200, 1'b0, 8));
    add_dump(stream);
    for (int k = 0; k < 5; k++) u_tlb.set_fault((page >> PAGE_BITS) + k, 1, k == 4);
    u_tlb.set_fault((page >> PAGE_BITS) + 5, 1);
    u_tlb.set_fault((page >> PAGE_BITS) + 6, 2);
    run_program(stream);
  endtask

  task automatic test_fault_only_first();
    tb_program_t stream;
    $display("  fault-only-first loads trimming vl at several elements and across pages");
    add_prologue(stream);
    for (int k = 0; k < 4; k++) begin
      int unsigned elements[4] = '{7, 23, 40, 0};
      longint unsigned page;
      page = DataBase + (4 + k) * 4096;
      stream.push_back(gen.set_vtype(64, 32, 2));
      stream.push_back(vleff(32, 8, page - 4 * elements[k]));
      stream.push_back(csr_read(CsrVl));
      stream.push_back(v_op("vadd.vv", 16, 8, 12));
      stream.push_back(vse(32, 16, DataBase + 12 * 4096 + k * 256));
    end
    stream.push_back(gen.set_vtype(512, 8, 3));
    stream.push_back(vleff(8, 8, DataBase + 9 * 4096 - 300));
    stream.push_back(csr_read(CsrVl));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(v_op("vmslt.vx", 0, 4, 0));
    stream.push_back(vleff(16, 2, DataBase + 10 * 4096 - 20, 1'b1));
    stream.push_back(csr_read(CsrVl));
    add_dump(stream);
    for (int k = 0; k < 4; k++) u_tlb.set_fault(((DataBase >> PAGE_BITS) + 4 + k), 1);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 9), 2);
    u_tlb.set_fault(((DataBase >> PAGE_BITS) + 10), 1);
    run_program(stream);
  endtask

  task automatic test_dr06_indexed();
    tb_program_t stream;
    $display("  vluxei32.v at m8 over 128 pages behind a slow TLB");
    u_tlb.set_latency(40);
    add_prologue(stream);
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 12));
    stream.push_back(v_op("vadd.vx", 16, 16, 64'h48));
    stream.push_back(vindexed(1'b0, 1'b0, 32, 8, DataBase, 16));
    stream.push_back(v_op("vadd.vv", 24, 8, 8));
    stream.push_back(vindexed(1'b0, 1'b1, 32, 0, DataBase + 8, 16));
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic test_indexed_self_overlap();
    tb_program_t stream;
    longint unsigned page;
    $display("  vluxei32.v v8, (a0), v8 at SEW 8 faulting at element 5, resumed");
    page = DataBase + 6 * 4096;
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vid(8));
    stream.push_back(v_op("vsll.vi", 8, 8, 9));
    stream.push_back(gen.set_vtype(40, 8, 0));
    stream.push_back(vindexed(1'b0, 1'b0, 32, 8, page - 5 * 512 + 16, 8));
    add_dump(stream);
    u_tlb.set_fault(page >> PAGE_BITS, 1);
    run_program(stream);
  endtask

  task automatic test_ordered_store();
    tb_program_t stream;
    $display("  ordered indexed stores and loads: each element only after the previous response");
    setup_random_env();
    u_mem.set_latency(10, 60);
    run_init_only();

    // Send data and flag elements to different blocks and pages, then one address many times
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(vid(16));
    stream.push_back(v_op("vsll.vi", 16, 16, 7));
    stream.push_back(vid(8));
    for (int k = 0; k < 3; k++) begin
      stream.push_back(vindexed(1'b1, 1'b1, 32, 8, DataBase + k * 1000 * 4, 16));
      stream.push_back(v_op("vadd.vi", 8, 8, 3));
    end
    stream.push_back(vindexed(1'b0, 1'b1, 32, 12, DataBase + 4, 16));
    stream.push_back(v_op("vsrl.vi", 16, 16, 9));
    stream.push_back(v_op("vsll.vi", 16, 16, 2));
    stream.push_back(vindexed(1'b1, 1'b1, 32, 8, DataBase + 4 * 4096, 16));
    stream.push_back(gen.set_vtype(16, 8, 0));
    stream.push_back(v_mv("vmv.v.i", 16, 0));
    stream.push_back(vindexed(1'b1, 1'b1, 8, 8, DataBase + 5 * 4096 + 3, 16));
    u_mem.set_serial_check(1'b1);
    run_program(stream, 1'b0);
    u_mem.set_serial_check(1'b0);

    stream.delete();
    add_dump(stream);
    run_program(stream);
  endtask

  // ---------------------------------------------------------------------------
  // Strided and indexed rates
  // ---------------------------------------------------------------------------

  longint unsigned class_first = 0;
  longint unsigned class_last = 0;
  longint unsigned class_beats = 0;
  bit class_probe_loads = 1'b1;

  always @(posedge clk) begin
    if (rst_n && probe_enable) begin
      if (class_probe_loads) begin
        if (axi_req.ar_valid && axi_resp.ar_ready && class_first == 0) class_first = cycle;
        if (axi_resp.r_valid && axi_req.r_ready) begin
          class_last = cycle;
          class_beats++;
        end
      end else begin
        if (axi_req.aw_valid && axi_resp.aw_ready && class_first == 0) class_first = cycle;
        if (axi_req.w_valid && axi_resp.w_ready) begin
          class_last = cycle;
          class_beats++;
        end
      end
    end
  end

  // Every element has its own 32-byte block, so each one is exactly one AXI beat
  task automatic test_perf_access(bit store, bit indexed);
    tb_program_t stream;
    real rate;
    string name;
    int unsigned elements;
    setup_perf_env();
    run_init_only();
    stream.push_back(gen.set_vtype(128, 32, 3));
    stream.push_back(vid(24));
    stream.push_back(v_op("vsll.vi", 24, 24, 6));
    run_program(stream, 1'b0);

    stream.delete();
    class_first = 0;
    class_last = 0;
    class_beats = 0;
    class_probe_loads = !store;
    probe_enable = 1'b1;
    elements = 0;
    for (int i = 0; i < 8; i++) begin
      longint unsigned base;
      base = DataBase + i * 128 * 64;
      if (indexed) stream.push_back(vindexed(store, 1'b0, 32, (i % 2) * 8, base, 24));
      else stream.push_back(vstrided(store, 32, (i % 2) * 8, base, 64));
      elements += 128;
    end
    run_program(stream, 1'b0);
    probe_enable = 1'b0;

    stream.delete();
    add_dump(stream);
    run_program(stream);
    name = indexed ? "indexed" : "strided";
    name = {name, store ? "_store" : "_load", "_e32_rate"};
    $display("  %0d of %0d element beats from cycle %0d to %0d", class_beats, elements, class_first,
             class_last);
    if (class_beats != elements) begin
      mismatch($sformatf("%0d element beats, expected %0d", class_beats, elements));
      rate = 0.0;
    end else begin
      rate = 100.0 * real'(elements) / real'(class_last - class_first + 1);
    end
    report_perf(name, rate, store ? 45.0 : 85.0, "% of one element per cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  task automatic run_class_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "random_fdiv": test_random_class("fdiv");
      "random_intmul": test_random_class("intmul");
      "random_permute": test_random_class("permute");
      "random_mem_ext": test_random_class("mem");
      "random_intmul_e64": test_random_corner("intmul");
      "random_permute_mf8": test_random_corner("permute");
      "dr05_vfdiv_flags": test_dr05_vfdiv();
      "vxsat_order": test_vxsat_order();
      "subnormal_formats": test_subnormal_formats();
      "int_div_edges": test_int_div_edges();
      "vfredosum_nan": test_vfredosum_nan();
      "vrgather_past_vlmax": test_vrgather_past_vlmax();
      "segment_resume": test_segment_resume();
      "fault_only_first": test_fault_only_first();
      "dr06_indexed": test_dr06_indexed();
      "indexed_self_overlap": test_indexed_self_overlap();
      "ordered_store": test_ordered_store();
      "perf_strided_load": test_perf_access(1'b0, 1'b0);
      "perf_indexed_load": test_perf_access(1'b0, 1'b1);
      "perf_strided_store": test_perf_access(1'b1, 1'b0);
      "perf_indexed_store": test_perf_access(1'b1, 1'b1);
      default: begin
        if (name.len() > 6 && name.substr(0, 5) == "spike_") test_spike_replay(name.substr(6, name.len() - 1));
        else found = 1'b0;
      end
    endcase
  endtask

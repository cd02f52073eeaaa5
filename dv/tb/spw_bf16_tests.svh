// BF16 top-level tests, included in tb_top

  localparam logic [5:0] Funct6Vfwmaccbf16 = 6'b111011;
  localparam logic [5:0] Funct6Vfunary0 = 6'b010010;
  localparam logic [4:0] Vs1Vfwcvtbf16 = 5'b01101;
  localparam logic [4:0] Vs1Vfncvtbf16 = 5'b11101;

  // Pages of the BF16 tests inside the data area
  localparam longint unsigned Bf16Page = DataBase;
  localparam longint unsigned Bf16SubnormalPage = DataBase + 2 * 4096;
  localparam longint unsigned F32EdgePage = DataBase + 3 * 4096;
  localparam longint unsigned F32SmallPage = DataBase + 4 * 4096;
  localparam longint unsigned Bf16StorePage = DataBase + 10 * 4096;

  // Instruction builders
  function automatic tb_insn_t vfwcvtbf16(int unsigned vd, int unsigned vs2, bit masked = 1'b0);
    return make(enc_opv(Funct6Vfunary0, !masked, vs2, Vs1Vfwcvtbf16, OpFvv, vd), 0, 0, 0,
                $sformatf("vfwcvtbf16.f.f.v v%0d, v%0d%s", vd, vs2, masked ? ", v0.t" : ""));
  endfunction

  function automatic tb_insn_t vfncvtbf16(int unsigned vd, int unsigned vs2, bit masked = 1'b0);
    return make(enc_opv(Funct6Vfunary0, !masked, vs2, Vs1Vfncvtbf16, OpFvv, vd), 0, 0, 0,
                $sformatf("vfncvtbf16.f.f.w v%0d, v%0d%s", vd, vs2, masked ? ", v0.t" : ""));
  endfunction

  function automatic tb_insn_t vfwmaccbf16_vv(int unsigned vd, int unsigned vs1, int unsigned vs2,
                                              bit masked = 1'b0);
    return make(enc_opv(Funct6Vfwmaccbf16, !masked, vs2, vs1, OpFvv, vd), 0, 0, 0,
                $sformatf("vfwmaccbf16.vv v%0d, v%0d, v%0d%s", vd, vs1, vs2,
                          masked ? ", v0.t" : ""));
  endfunction

  function automatic tb_insn_t vfwmaccbf16_vf(int unsigned vd, logic [63:0] scalar,
                                              int unsigned vs2, bit masked = 1'b0);
    return make(enc_opv(Funct6Vfwmaccbf16, !masked, vs2, FRs1, OpFvf, vd), 0, 0, scalar,
                $sformatf("vfwmaccbf16.vf v%0d, f%0d(%h), v%0d%s", vd, FRs1, scalar, vs2,
                          masked ? ", v0.t" : ""));
  endfunction

  // BF16 values
  function automatic logic [15:0] bf16_signaling();
    return {1'(gen.rnd(2)), 8'hff, 1'b0, 6'(gen.rnd(63) + 1)};
  endfunction

  function automatic logic [15:0] bf16_subnormal();
    return {1'(gen.rnd(2)), 8'h00, 7'(gen.rnd(127) + 1)};
  endfunction

  function automatic logic [15:0] bf16_special();
    case (gen.rnd(16))
      0: return 16'h0000;
      1: return 16'h8000;
      2: return 16'h7f80;
      3: return 16'hff80;
      4: return 16'h7fc0;
      5: return bf16_signaling();
      6: return 16'h0001;
      7: return 16'h007f;
      8: return 16'h0080;
      9: return 16'h7f7f;
      10: return 16'h3f80;
      11: return 16'hbf81;
      12: return bf16_subnormal();
      default: return 16'(gen.rnd(65536));
    endcase
  endfunction

  // Normal BF16 of moderate size, so products with subnormals stay in the FP32 range
  function automatic logic [15:0] bf16_moderate();
    return {1'(gen.rnd(2)), 8'(100 + gen.rnd(60)), 7'(gen.rnd(128))};
  endfunction

  // FP32 values at the BF16 rounding, overflow and underflow boundaries
  function automatic logic [31:0] f32_narrow_edge();
    logic [31:0] magnitude;
    case (gen.rnd(12))
      0: magnitude = 32'h7f7f_8000 + 32'(gen.rnd(3)) - 32'd1;
      1: magnitude = 32'h7f7f_ffff - 32'(gen.rnd(2) << 15);
      2: magnitude = 32'h7f7f_0000 + 32'(gen.rnd(65536));
      3: magnitude = 32'h0080_0000 - 32'(gen.rnd(65536));
      4: magnitude = 32'h007f_8000 + 32'(gen.rnd(3)) - 32'd1;
      5: magnitude = 32'(gen.rnd(32'h0002_0000));
      6: magnitude = 32'h0000_8000 + 32'(gen.rnd(3)) - 32'd1;
      7: magnitude = {9'(gen.rnd(512)), 7'(gen.rnd(128)), 16'h8000};
      8: magnitude = 32'h7f80_0000 | 32'(gen.rnd(32'h007f_ffff) + 1);
      9: magnitude = 32'h7f80_0000;
      10: magnitude = 32'(gen.rnd(32'h0080_0000));
      default: magnitude = 32'(gen.rnd(32'h7f80_0000));
    endcase
    return {1'(gen.rnd(2)), magnitude[30:0]};
  endfunction

  function automatic void preload_half(longint unsigned vaddr, logic [15:0] value);
    preload(vaddr, value[7:0]);
    preload(vaddr + 1, value[15:8]);
  endfunction

  function automatic void preload_word(longint unsigned vaddr, logic [31:0] value);
    for (int b = 0; b < 4; b++) preload(vaddr + b, value[b*8+:8]);
  endfunction

  // Fill the BF16 pages and the FP32 pages
  function automatic void preload_bf16_pages();
    for (int i = 0; i < 4096; i++) begin
      preload_half(Bf16Page + 2 * i, gen.coin(50) ? bf16_special() : bf16_moderate());
    end
    for (int i = 0; i < 2048; i++) begin
      preload_half(Bf16SubnormalPage + 2 * i, gen.coin(60) ? bf16_subnormal() :
                   gen.coin(75) ? bf16_moderate() : bf16_special());
    end
    for (int i = 0; i < 1024; i++) begin
      preload_word(F32EdgePage + 4 * i, f32_narrow_edge());
      preload_word(F32SmallPage + 4 * i, {1'(gen.rnd(2)), 8'(gen.rnd(8)), 23'(gen.rnd(32'h7f_ffff))});
    end
  endfunction

  // Boxed scalar, or an improperly boxed one now and then
  function automatic logic [63:0] bf16_scalar();
    if (gen.coin(85)) return box16(bf16_special());
    return gen.rnd64();
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  // Every instruction at LMUL 1/4 to 4, masked and unmasked, each shape in its own rounding mode
  task automatic test_bf16_shapes();
    tb_program_t stream;
    $display("  the four BF16 instructions at LMUL mf4 to m4, masked and unmasked");
    preload_bf16_pages();
    add_prologue(stream);
    for (int lmul = -2; lmul <= 2; lmul++) begin
      int unsigned vlmax;
      int unsigned regs;
      vlmax = gen.vlmax_of(16, lmul);
      regs = (lmul > 0) ? (1 << lmul) : 1;

      // Leave a tail at every shape
      stream.push_back(gen.set_vtype(vlmax - 1 - gen.rnd(vlmax / 4), 16, lmul));
      stream.push_back(csr_op("csrrwi", CsrFrm, lmul + 2));
      stream.push_back(vle(16, 4, Bf16Page + (lmul + 2) * 512));
      stream.push_back(vle(16, 12, Bf16Page + (lmul + 2) * 512 + 256));
      stream.push_back(vfwcvtbf16(16, 4));
      stream.push_back(vfwcvtbf16(24, 12, 1'b1));
      stream.push_back(vfwmaccbf16_vv(16, 4, 12));
      stream.push_back(vfwmaccbf16_vv(24, 12, 4, 1'b1));
      stream.push_back(vfwmaccbf16_vf(16, box16(bf16_moderate()), 12));
      stream.push_back(vfwmaccbf16_vf(24, box16(bf16_special()), 4, 1'b1));
      stream.push_back(vfncvtbf16(8, 16));
      stream.push_back(vfncvtbf16(4 + regs * 2, 24, 1'b1));
      stream.push_back(vse(16, 8, Bf16StorePage + (lmul + 2) * 512));
      stream.push_back(csr_read(CsrFflags));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // A neighbouring load traps and is resumed, and BF16 instructions start at a nonzero vstart
  task automatic test_bf16_vstart();
    tb_program_t stream;
    longint unsigned fault_page;
    $display("  BF16 instructions around a trapping vle16, and resumed at vstart");
    setup_random_env();
    preload_bf16_pages();
    fault_page = DataBase + 6 * 4096;
    for (int i = 0; i < 256; i++) preload_half(fault_page - 128 + 2 * i, bf16_special());
    add_prologue(stream);

    // Trap at element 20 of a load, with BF16 consumers behind it
    stream.push_back(gen.set_vtype(64, 16, 1));
    stream.push_back(vle(16, 12, Bf16Page));
    stream.push_back(vfwmaccbf16_vv(16, 12, 14));
    stream.push_back(vle(16, 4, fault_page - 40));
    stream.push_back(vfwcvtbf16(8, 4));
    stream.push_back(vfwmaccbf16_vf(16, box16(16'h3fc0), 4, 1'b1));
    stream.push_back(vfncvtbf16(2, 16));

    // A trap at element 5 of a load between a producer and its consumer
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vfwcvtbf16(24, 12));
    stream.push_back(vle(16, 6, fault_page + 4096 - 10));
    stream.push_back(vfwmaccbf16_vv(24, 6, 13));
    stream.push_back(vfncvtbf16(7, 24, 1'b1));

    // Start each instruction part way, as after a trap taken inside it
    stream.push_back(gen.set_vtype(60, 16, 1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 7));
    stream.push_back(vfwcvtbf16(16, 12));
    stream.push_back(csr_op("csrrwi", CsrVstart, 3));
    stream.push_back(vfwmaccbf16_vv(16, 4, 12, 1'b1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 31));
    stream.push_back(vfwmaccbf16_vf(16, box16(16'hc040), 4));
    stream.push_back(csr_op("csrrwi", CsrVstart, 17));
    stream.push_back(vfncvtbf16(10, 16, 1'b1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 30));
    stream.push_back(vfncvtbf16(12, 16));
    stream.push_back(csr_read(CsrVstart));
    add_dump(stream);
    u_tlb.set_fault(fault_page >> PAGE_BITS, 1);
    u_tlb.set_fault((fault_page + 4096) >> PAGE_BITS, 2);
    run_program(stream);
  endtask

  // BF16 subnormals into small FP32 accumulators, in every rounding mode
  task automatic test_bf16_subnormal();
    tb_program_t stream;
    $display("  BF16 subnormal products and conversions into FP32, all rounding modes");
    preload_bf16_pages();
    add_prologue(stream);
    for (int mode = 0; mode < 5; mode++) begin
      stream.push_back(gen.set_vtype(32, 32, 1));
      stream.push_back(vle(32, 16, F32SmallPage + mode * 256));
      stream.push_back(vle(32, 18, F32SmallPage + mode * 256 + 128));
      stream.push_back(vle(32, 20, F32SmallPage + mode * 256 + 64));
      stream.push_back(gen.set_vtype(32, 16, 0));
      stream.push_back(csr_op("csrrwi", CsrFrm, mode));
      stream.push_back(csr_op("csrrwi", CsrFflags, 0));
      stream.push_back(vle(16, 8, Bf16SubnormalPage + mode * 256));
      stream.push_back(vle(16, 9, Bf16SubnormalPage + mode * 256 + 64));
      stream.push_back(vfwmaccbf16_vf(16, box16(bf16_subnormal()), 9));
      stream.push_back(vfwmaccbf16_vf(20, box16(bf16_moderate()), 8, 1'b1));
      stream.push_back(vfwmaccbf16_vv(18, 8, 9));
      stream.push_back(vfwcvtbf16(22, 8));
      stream.push_back(csr_read(CsrFflags));
      stream.push_back(vfncvtbf16(10, 18));
      stream.push_back(vfncvtbf16(11, 16));
      stream.push_back(csr_read(CsrFflags));
      stream.push_back(vse(32, 18, Bf16StorePage + mode * 256, 1'b0, 1));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // Signaling and quiet NaNs in every operand, infinity times zero
  task automatic test_bf16_nan();
    tb_program_t stream;
    $display("  signaling and quiet NaNs in each BF16 operand, and infinity times zero");
    for (int i = 0; i < 256; i++) begin
      preload_half(Bf16Page + 2 * i, gen.coin(40) ? bf16_signaling() : gen.coin(30) ? 16'h7fc0 :
                   bf16_special());
      preload_half(Bf16Page + 512 + 2 * i, gen.coin(50) ? 16'h7f80 : 16'h0000);
      preload_word(F32EdgePage + 4 * i, gen.coin(40) ? {1'(gen.rnd(2)), 9'h1fe, 22'(gen.rnd(32'h3f_ffff) + 1)}
                   : gen.coin(30) ? 32'h7fc0_0000 : f32_narrow_edge());
    end
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(vle(16, 4, Bf16Page));
    stream.push_back(vle(16, 5, Bf16Page + 512));
    stream.push_back(vle(16, 6, Bf16Page + 576));
    stream.push_back(vfwcvtbf16(8, 4));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));
    stream.push_back(vfwcvtbf16(10, 5));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(vfwmaccbf16_vv(10, 5, 6));
    stream.push_back(vfwmaccbf16_vv(12, 4, 5, 1'b1));
    stream.push_back(vfwmaccbf16_vf(14, box16(16'h7f81), 5));
    stream.push_back(vfwmaccbf16_vf(16, box16(16'hffa0), 5, 1'b1));
    stream.push_back(vfwmaccbf16_vf(18, box16(16'h7f80), 6));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(csr_op("csrrwi", CsrFflags, 0));

    // Signaling NaN accumulators
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(vle(32, 20, F32EdgePage));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vfwmaccbf16_vf(20, box16(16'h3f80), 5));
    stream.push_back(csr_read(CsrFflags));
    stream.push_back(vfncvtbf16(22, 20));
    stream.push_back(vfncvtbf16(23, 10, 1'b1));
    stream.push_back(csr_read(CsrFflags));
    add_dump(stream);
    run_program(stream);
  endtask

  // Design review DR-15: an improperly boxed scalar is the BF16 canonical NaN, never 0x7E00
  task automatic test_dr15_bf16_unboxed();
    tb_program_t stream;
    logic [63:0] scalars[6] = '{
        64'hffff_ffff_3f80_0000,
        64'h0000_0000_0000_3f80,
        64'h7fff_ffff_ffff_3f80,
        64'hffff_fffe_ffff_4000,
        64'hffff_ffff_ffff_3f80,
        64'hffff_ffff_ffff_7e00
    };
    $display("  vfwmaccbf16.vf v8, fa0, v4 with fa0 = ffffffff_3f800000 and other scalars");
    for (int i = 0; i < 256; i++) begin
      preload_half(Bf16Page + 2 * i, 16'h3f80);
      preload_half(Bf16Page + 512 + 2 * i, 16'h4180);
    end
    add_prologue(stream);
    foreach (scalars[s]) begin
      stream.push_back(gen.set_vtype(64, 32, 1));
      stream.push_back(v_mv("vmv.v.i", 8, 0));
      stream.push_back(gen.set_vtype(32, 16, 0));
      stream.push_back(vle(16, 4, Bf16Page + (s % 2) * 512));
      stream.push_back(csr_op("csrrwi", CsrFflags, 0));
      stream.push_back(vfwmaccbf16_vf(8, scalars[s], 4));
      stream.push_back(csr_read(CsrFflags));
      stream.push_back(vse(32, 8, Bf16StorePage + s * 256, 1'b0, 1));
    end

    // The FP16 form keeps its own substitute
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(v_op("vfwmacc.vf", 12, 4, 64'hffff_ffff_3f80_0000));
    add_dump(stream);
    run_program(stream);
  endtask

  // FP32 to BF16 across overflow, underflow and ties in every rounding mode
  task automatic test_bf16_narrow_limits();
    tb_program_t stream;
    $display("  vfncvtbf16 overflow, underflow and ties in all five rounding modes");
    preload_bf16_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vle(32, 8, F32EdgePage));
    stream.push_back(vle(32, 16, F32EdgePage + 256));
    for (int mode = 0; mode < 5; mode++) begin
      stream.push_back(gen.set_vtype(64, 16, 1));
      stream.push_back(csr_op("csrrwi", CsrFrm, mode));
      stream.push_back(csr_op("csrrwi", CsrFflags, 0));
      stream.push_back(vfncvtbf16((mode < 3) ? 2 * mode + 2 : 2 * mode + 6, 8));
      stream.push_back(csr_read(CsrFflags));
      stream.push_back(gen.set_vtype(64 - 7 * mode, 16, 1));
      stream.push_back(vfncvtbf16(24 + 2 * (mode % 3), 16, mode % 2 == 1));
      stream.push_back(csr_read(CsrFcsr));
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // Every shape that the BF16 forms reserve, then a legal one to show nothing changed
  task automatic test_bf16_illegal();
    tb_program_t stream;
    int unsigned widths[3] = '{8, 32, 64};
    $display("  BF16 forms at SEW 8, 32 and 64, LMUL 8, misaligned, overlapping and frm 5");
    preload_bf16_pages();
    add_prologue(stream);
    foreach (widths[w]) begin
      stream.push_back(gen.set_vtype(8, widths[w], 0));
      stream.push_back(vfwcvtbf16(8, 4));
      stream.push_back(vfncvtbf16(4, 8));
      stream.push_back(vfwmaccbf16_vv(8, 4, 5));
      stream.push_back(vfwmaccbf16_vf(8, box16(16'h3f80), 4));
    end
    stream.push_back(gen.set_vtype(32, 16, 3));
    stream.push_back(vfwcvtbf16(16, 0));
    stream.push_back(vfncvtbf16(0, 16));
    stream.push_back(vfwmaccbf16_vv(16, 0, 8));
    stream.push_back(vfwmaccbf16_vf(16, box16(16'h3f80), 8));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vfwcvtbf16(9, 4));
    stream.push_back(vfwcvtbf16(8, 8));
    stream.push_back(vfncvtbf16(4, 9));
    stream.push_back(vfncvtbf16(5, 4));
    stream.push_back(vfwmaccbf16_vv(8, 8, 5));
    stream.push_back(vfwmaccbf16_vf(0, box16(16'h3f80), 4, 1'b1));
    stream.push_back(vfwcvtbf16(0, 4, 1'b1));
    stream.push_back(csr_op("csrrwi", CsrFrm, 5));
    stream.push_back(vfncvtbf16(4, 8));
    stream.push_back(vfwmaccbf16_vv(8, 4, 5));
    stream.push_back(vfwcvtbf16(10, 4));
    stream.push_back(csr_op("csrrwi", CsrFrm, 7));
    stream.push_back(vfwmaccbf16_vf(8, box16(16'h3f80), 4));
    stream.push_back(csr_op("csrrwi", CsrFrm, 0));
    stream.push_back(vsetvl(10, 64'h00d));
    stream.push_back(vfwcvtbf16(8, 4));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vfwmaccbf16_vv(12, 4, 5));
    add_dump(stream);
    run_program(stream);
  endtask

  // Design review DR-18: one source is also the upper half of the accumulator
  task automatic test_dr18_bf16_overlap();
    tb_program_t stream;
    $display("  vfwmaccbf16.vv v8, v1, v9 at e16 m1 after vle16.v v9, and the LMUL 2 form");
    preload_bf16_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vle(16, 9, Bf16Page));
    stream.push_back(vle(16, 1, Bf16Page + 64));
    stream.push_back(vfwmaccbf16_vv(8, 1, 9));
    stream.push_back(vle(16, 11, Bf16Page + 128));
    stream.push_back(vfwmaccbf16_vf(10, box16(16'h3f90), 11, 1'b1));
    stream.push_back(vle(16, 13, Bf16Page + 192));
    stream.push_back(vfwcvtbf16(12, 13));
    stream.push_back(gen.set_vtype(61, 16, 1));
    stream.push_back(vle(16, 18, Bf16Page + 256));
    stream.push_back(vfwmaccbf16_vv(16, 2, 18));
    stream.push_back(vfwmaccbf16_vv(16, 18, 4, 1'b1));
    add_dump(stream);
    run_program(stream);
  endtask

  // vfwmaccbf16 chained on vle16 producers in the measurement environment
  task automatic test_bf16_chain();
    tb_program_t stream;
    $display("  vfwmaccbf16 and vfwcvtbf16 chained on vle16 producers at LMUL 1 and 4");
    setup_perf_env();
    preload_bf16_pages();
    run_init_only();
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(vle(16, 4, Bf16Page));
    stream.push_back(vle(16, 5, Bf16Page + 64));
    stream.push_back(vfwmaccbf16_vv(8, 4, 5));
    stream.push_back(vfwmaccbf16_vf(10, box16(16'h4040), 4));
    stream.push_back(gen.set_vtype(128, 16, 2));
    stream.push_back(vle(16, 4, Bf16Page + 256));
    stream.push_back(vfwmaccbf16_vv(16, 4, 12));
    stream.push_back(vle(16, 12, Bf16Page + 512));
    stream.push_back(vfwmaccbf16_vf(24, box16(16'hbe00), 12));
    stream.push_back(vfwcvtbf16(16, 12));
    stream.push_back(vfncvtbf16(4, 24));
    add_dump(stream);
    run_program(stream);
  endtask

  // Random BF16 stream with loads, stores and other FP operations
  task automatic test_random_bf16();
    tb_program_t stream;
    $display("  random BF16 instructions among loads, stores and FP operations");
    setup_random_env();
    preload_bf16_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 16, 0));
    for (int i = 0; i < 300; i++) begin
      int unsigned draw;
      int lmul;
      draw = gen.rnd(100);
      lmul = gen.cur_lmul;
      if (draw < 6) begin
        lmul = int'(gen.rnd(5)) - 2;
        stream.push_back(gen.set_vtype(gen.coin(20) ? gen.rnd(4) : 1 + gen.rnd(gen.vlmax_of(16, lmul)),
                                       gen.coin(90) ? 16 : 32, lmul, gen.coin(50), gen.coin(50)));
      end else if (draw < 9) begin
        stream.push_back(csr_op("csrrwi", CsrFrm, gen.coin(90) ? gen.rnd(5) : 5 + gen.rnd(3)));
      end else if (draw < 11) begin
        stream.push_back(csr_read(CsrFflags));
      end else if (draw < 21) begin
        stream.push_back(vfwcvtbf16(gen.pick_reg(lmul + 1), gen.pick_reg(lmul), gen.coin(30)));
      end else if (draw < 31) begin
        stream.push_back(vfncvtbf16(gen.pick_reg(lmul), gen.pick_reg(lmul + 1), gen.coin(30)));
      end else if (draw < 43) begin
        stream.push_back(vfwmaccbf16_vv(gen.pick_reg(lmul + 1), gen.pick_reg(lmul),
                                        gen.pick_reg(lmul), gen.coin(30)));
      end else if (draw < 55) begin
        stream.push_back(vfwmaccbf16_vf(gen.pick_reg(lmul + 1), bf16_scalar(), gen.pick_reg(lmul),
                                        gen.coin(30)));
      end else if (draw < 68) begin
        stream.push_back(vle(16, gen.pick_reg(lmul), Bf16Page + 2 * gen.rnd(3072), gen.coin(20)));
      end else if (draw < 74) begin
        stream.push_back(vse(16, gen.pick_reg(lmul), Bf16StorePage + 2 * gen.rnd(3072), gen.coin(20)));
      end else if (draw < 80) begin
        stream.push_back(gen.random_mem_insn());
      end else begin
        stream.push_back(gen.random_fp_insn());
      end
      if (i % 100 == 99) add_dump(stream);
    end
    add_dump(stream);
    run_program(stream);
  endtask

  // SGEMM inner loop of vle16 and eight vfwmaccbf16.vf, measured as the FP16 form is
  task automatic test_perf_sgemm_bf16();
    tb_program_t stream;
    real busy;
    setup_perf_env();
    preload_bf16_pages();
    run_init_only();
    clear_probes();
    probe_enable = 1'b1;
    stream.push_back(gen.set_vtype(32, 16, 0));
    for (int i = 0; i < 256; i++) begin
      int unsigned b_reg;
      b_reg = (i % 2 == 0) ? 8 : 9;
      stream.push_back(vle(16, b_reg, Bf16Page + (i % 64) * VLENB));
      for (int k = 0; k < 8; k++) begin
        stream.push_back(vfwmaccbf16_vf(16 + 2 * k, box16(bf16_moderate()), b_reg));
      end
    end
    add_dump(stream);
    run_program(stream);
    probe_enable = 1'b0;
    busy = (fma_last_cycle > fma_first_cycle)
        ? 100.0 * real'(fma_uop_cycles) / real'(fma_last_cycle - fma_first_cycle + 1) : 0.0;
    $display("  %0d FMA micro-op cycles over %0d cycles", fma_uop_cycles,
             fma_last_cycle - fma_first_cycle + 1);
    report_perf("sgemm_vfwmaccbf16_fma_busy", busy, 85.0, "%");
  endtask

  task automatic run_bf16_test(string name, output bit found);
    found = 1'b1;
    gen = new(seed, DataBase, DataPages);
    case (name)
      "bf16_shapes": test_bf16_shapes();
      "bf16_vstart": test_bf16_vstart();
      "bf16_subnormal": test_bf16_subnormal();
      "bf16_nan": test_bf16_nan();
      "dr15_bf16_unboxed": test_dr15_bf16_unboxed();
      "bf16_narrow_limits": test_bf16_narrow_limits();
      "bf16_illegal": test_bf16_illegal();
      "dr18_bf16_overlap": test_dr18_bf16_overlap();
      "bf16_chain": test_bf16_chain();
      "random_bf16": test_random_bf16();
      "perf_sgemm_bf16": test_perf_sgemm_bf16();
      default: found = 1'b0;
    endcase
  endtask

// BF16 dispatch tests

  localparam int Bf16SweepCount = 20000;

  // BF16 encodings
  function automatic logic [31:0] vfwcvtbf16(input int vd, input int vs2, input bit vm = 1);
    return opv(6'b010010, vm, 5'(vs2), 5'b01101, FVV, 5'(vd));
  endfunction

  function automatic logic [31:0] vfncvtbf16(input int vd, input int vs2, input bit vm = 1);
    return opv(6'b010010, vm, 5'(vs2), 5'b11101, FVV, 5'(vd));
  endfunction

  function automatic logic [31:0] vfwmaccbf16_vv(input int vd, input int vs1, input int vs2,
                                                 input bit vm = 1);
    return opv(6'b111011, vm, 5'(vs2), 5'(vs1), FVV, 5'(vd));
  endfunction

  function automatic logic [31:0] vfwmaccbf16_vf(input int vd, input int rs1, input int vs2,
                                                 input bit vm = 1);
    return opv(6'b111011, vm, 5'(vs2), 5'(rs1), FVF, 5'(vd));
  endfunction

  // Expect one verdict for the three widening forms on one set of registers
  task automatic expect_bf16_widening(input int vd, input int vs2, input int vs1, input bit vm,
                                      input bit legal, input string what);
    expect_verdict(vfwcvtbf16(vd, vs2, vm), legal, {"vfwcvtbf16.f.f.v ", what});
    expect_verdict(vfwmaccbf16_vv(vd, vs1, vs2, vm), legal, {"vfwmaccbf16.vv ", what});
    expect_verdict(vfwmaccbf16_vf(vd, 1, vs2, vm), legal, {"vfwmaccbf16.vf ", what}, '0,
                   64'hffff_ffff_ffff_3f80);
  endtask

  // Verdicts by SEW, LMUL, alignment, overlap, mask, vill, vl and frm
  task automatic test_bf16_legality();
    int vl;
    int lmul_codes[6] = '{0, 1, 2, 3, 7, 6};
    bit lmul_legal[6] = '{1, 1, 1, 0, 1, 1};
    $display("dispatch: BF16 legality");

    // Check each SEW at m1
    for (int sew = 8; sew <= 64; sew *= 2) begin
      setvl(8, sew, 0, vl);
      expect_bf16_widening(8, 16, 24, 1'b1, sew == 16, $sformatf("at e%0d m1", sew));
      expect_verdict(vfncvtbf16(8, 16), sew == 16, $sformatf("vfncvtbf16.f.f.w at e%0d m1", sew));
    end

    // Check each LMUL at e16, widening groups past 8 registers failing
    for (int i = 0; i < 6; i++) begin
      setvl(8, 16, lmul_codes[i], vl);
      expect_bf16_widening(16, 8, 24, 1'b1, lmul_legal[i], $sformatf("at e16 lmul code %0d",
                                                                     lmul_codes[i]));
      expect_verdict(vfncvtbf16(16, 8), lmul_legal[i], $sformatf(
                     "vfncvtbf16.f.f.w at e16 lmul code %0d", lmul_codes[i]));
    end

    // Check group alignment at m2
    setvl(8, 16, 1, vl);
    expect_bf16_widening(18, 8, 24, 1'b1, 0, "v18 at m2, wide group not a multiple of 4");
    expect_bf16_widening(20, 8, 24, 1'b1, 1, "v20 at m2");
    expect_bf16_widening(20, 9, 24, 1'b1, 0, "odd source at m2");
    expect_verdict(vfwmaccbf16_vv(20, 25, 8), 0, "vfwmaccbf16.vv odd vs1 at m2");
    expect_bf16_widening(30, 8, 24, 1'b1, 0, "v30 at m2, group past v31");
    expect_verdict(vfncvtbf16(16, 10), 0, "vfncvtbf16.f.f.w wide source v10 at m2");
    expect_verdict(vfncvtbf16(17, 12), 0, "vfncvtbf16.f.f.w odd destination at m2");
    expect_verdict(vfncvtbf16(16, 12), 1, "vfncvtbf16.f.f.w v16, v12 at m2");

    // Check overlaps at m1
    setvl(8, 16, 0, vl);
    expect_bf16_widening(8, 9, 2, 1'b1, 1, "source in the highest destination register");
    expect_bf16_widening(8, 8, 2, 1'b1, 0, "source in the lowest destination register");
    expect_bf16_widening(30, 31, 2, 1'b1, 1, "source v31 in the highest register");
    expect_verdict(vfwmaccbf16_vv(8, 9, 2), 1, "vfwmaccbf16.vv vs1 in the highest register");
    expect_verdict(vfwmaccbf16_vv(8, 8, 2), 0, "vfwmaccbf16.vv vs1 in the lowest register");
    expect_verdict(vfwmaccbf16_vv(8, 9, 9), 1, "vfwmaccbf16.vv v8, v9, v9");
    expect_verdict(vfncvtbf16(8, 8), 1, "vfncvtbf16.f.f.w into the lowest source register");
    expect_verdict(vfncvtbf16(9, 8), 0, "vfncvtbf16.f.f.w into the highest source register");

    // Check overlaps at m2 and mf2
    setvl(8, 16, 1, vl);
    expect_bf16_widening(8, 10, 4, 1'b1, 1, "source in the highest half at m2");
    expect_bf16_widening(8, 8, 4, 1'b1, 0, "source in the lowest half at m2");
    expect_verdict(vfncvtbf16(8, 8), 1, "vfncvtbf16.f.f.w v8, v8 at m2");
    expect_verdict(vfncvtbf16(10, 8), 0, "vfncvtbf16.f.f.w v10, v8 at m2");
    setvl(8, 16, 7, vl);
    expect_bf16_widening(8, 8, 4, 1'b1, 0, "fractional source overlapping at mf2");
    expect_bf16_widening(8, 9, 4, 1'b1, 1, "fractional source beside the destination at mf2");
    expect_verdict(vfncvtbf16(8, 8), 1, "vfncvtbf16.f.f.w v8, v8 at mf2");

    // Check masked forms writing v0
    setvl(8, 16, 0, vl);
    expect_bf16_widening(0, 8, 4, 1'b0, 0, "masked into v0");
    expect_bf16_widening(2, 8, 4, 1'b0, 1, "masked into v2");
    expect_bf16_widening(0, 8, 4, 1'b1, 1, "unmasked into v0");
    expect_verdict(vfncvtbf16(0, 8, 1'b0), 0, "masked vfncvtbf16.f.f.w into v0");
    expect_verdict(vfncvtbf16(1, 8, 1'b0), 1, "masked vfncvtbf16.f.f.w into v1");

    // Check reserved rounding modes, the exact widening convert ignoring frm
    for (int frm_value = 5; frm_value < 8; frm_value++) begin
      csr_write(CSR_FRM, xlen_t'(frm_value));
      expect_verdict(vfwcvtbf16(8, 16), 1, $sformatf("vfwcvtbf16.f.f.v with frm %0d", frm_value));
      expect_verdict(vfncvtbf16(8, 16), 0, $sformatf("vfncvtbf16.f.f.w with frm %0d", frm_value));
      expect_verdict(vfwmaccbf16_vv(8, 24, 16), 0, $sformatf(
                     "vfwmaccbf16.vv with frm %0d", frm_value));
      expect_verdict(vfwmaccbf16_vf(8, 1, 16), 0, $sformatf(
                     "vfwmaccbf16.vf with frm %0d", frm_value), '0, 64'hffff_ffff_ffff_3f80);
    end
    csr_write(CSR_FRM, 0);

    // Check vl=0 and vill
    setvl(0, 16, 0, vl);
    check(vl == 0, "vsetvli avl 0 at e16");
    expect_bf16_widening(8, 16, 24, 1'b1, 1, "at vl 0");
    expect_verdict(vfncvtbf16(8, 16), 1, "vfncvtbf16.f.f.w at vl 0");
    setvl(8, 16, 5, vl);
    check(vl == 0, "e16 mf8 sets vill");
    expect_bf16_widening(8, 16, 24, 1'b1, 0, "under vill");
    expect_verdict(vfncvtbf16(8, 16), 0, "vfncvtbf16.f.f.w under vill");
    drain("after the BF16 verdicts");
  endtask

  // Fields sent to the sequencer, vstart and the .vf scalar
  task automatic test_bf16_fields();
    report_t result;
    int vl;
    int index;
    xlen_t boxed[8] = '{
        64'hffff_ffff_ffff_3f80,
        64'hffff_ffff_ffff_ff80,
        64'hffff_ffff_ffff_7e00,
        64'hffff_ffff_3f80_0000,
        64'h0000_0000_0000_3f80,
        64'h7fff_ffff_ffff_3f80,
        64'hfffe_ffff_ffff_0001,
        64'hffff_ffff_fffe_0001
    };
    logic [15:0] scalar_bits[8] = '{
        16'h3f80, 16'hff80, 16'h7e00, 16'h7fc0, 16'h7fc0, 16'h7fc0, 16'h7fc0, 16'h7fc0
    };
    $display("dispatch: BF16 operation codes, flags and scalars");
    setvl(8, 16, 0, vl);
    csr_write(CSR_FRM, 3);

    // Check the widening convert
    run1(vfwcvtbf16(8, 16), result);
    index = find_sent(UNIT_FPU, FPU_CVT_BF16);
    check(result.status == RPT_DONE && index >= 0, "vfwcvtbf16.f.f.v is sent to the FPU");
    if (index >= 0) begin
      vinsn_t sent;
      sent = sent_log[index].insn;
      check(sent.wide_dst && !sent.narrow && !sent.wide_vs2 && sent.sew == EW16
            && sent.vd.base == 8 && sent.vd.eew == EW32 && sent.vd.emul_log2 == 1
            && sent.vs2.base == 16 && sent.vs2.eew == EW16 && !sent.vs1.valid
            && !sent.vd_is_src && !sent.scalar_op && sent.vm,
            "vfwcvtbf16.f.f.v widens from e16 to e32");
    end

    // Check the narrowing convert, masked
    run1(vfncvtbf16(9, 16, 1'b0), result);
    index = find_sent(UNIT_FPU, FPU_CVT_BF16);
    check(result.status == RPT_DONE && index >= 0, "vfncvtbf16.f.f.w is sent to the FPU");
    if (index >= 0) begin
      vinsn_t sent;
      sent = sent_log[index].insn;
      check(sent.narrow && !sent.wide_dst && sent.sew == EW16 && sent.vd.base == 9
            && sent.vd.eew == EW16 && sent.vs2.base == 16 && sent.vs2.eew == EW32
            && sent.vs2.emul_log2 == 1 && !sent.vs1.valid && !sent.vm && sent.frm == RM_RUP,
            "vfncvtbf16.f.f.w narrows from e32 to e16 under the mask with frm");
    end

    // Check the widening multiply-add forms
    run1(vfwmaccbf16_vv(8, 24, 16), result);
    index = find_sent(UNIT_FMA, FMA_WMACC_BF16);
    check(result.status == RPT_DONE && index >= 0, "vfwmaccbf16.vv is sent to the FMA");
    if (index >= 0) begin
      vinsn_t sent;
      sent = sent_log[index].insn;
      check(sent.wide_dst && sent.vd_is_src && !sent.scalar_op && sent.sew == EW16
            && sent.vd.base == 8 && sent.vd.eew == EW32 && sent.vs1.valid && sent.vs1.base == 24
            && sent.vs1.eew == EW16 && sent.vs2.base == 16 && sent.vs2.eew == EW16
            && sent.frm == RM_RUP, "vfwmaccbf16.vv accumulates at e32");
    end
    run1(vfwmaccbf16_vf(8, 1, 16), result, '0, '0, 64'hffff_ffff_ffff_4000);
    index = find_sent(UNIT_FMA, FMA_WMACC_BF16);
    check(result.status == RPT_DONE && index >= 0 && sent_log[index].insn.scalar_op
          && !sent_log[index].insn.vs1.valid && sent_log[index].insn.vd_is_src
          && sent_log[index].insn.wide_dst, "vfwmaccbf16.vf takes a scalar");
    csr_write(CSR_FRM, 0);

    // Check vstart inside and past vl
    csr_write(CSR_VSTART, 3);
    run1(vfwmaccbf16_vv(8, 24, 16), result);
    index = find_sent(UNIT_FMA, FMA_WMACC_BF16);
    check(result.status == RPT_DONE && index >= 0 && sent_log[index].insn.vstart == 3,
          "vfwmaccbf16.vv with vstart 3 is sent with its vstart");
    csr_write(CSR_VSTART, 20);
    run1(vfncvtbf16(8, 16), result);
    index = find_sent(UNIT_FPU, FPU_CVT_BF16);
    check(result.status == RPT_DONE && index >= 0 && sent_log[index].insn.vstart == 20,
          "vfncvtbf16.f.f.w with vstart 20 past vl 8 is sent with its vstart");
    run1(vfwcvtbf16(8, 16), result);
    index = find_sent(UNIT_FPU, FPU_CVT_BF16);
    check(index >= 0 && sent_log[index].insn.vstart == 0, "vstart is 0 after a BF16 instruction");

    // Check NaN-boxing of the .vf scalar as BF16
    for (int i = 0; i < 8; i++) begin
      run1(vfwmaccbf16_vf(8, 1, 16), result, '0, '0, boxed[i]);
      index = find_sent(UNIT_FMA, FMA_WMACC_BF16);
      check(index >= 0 && sent_log[index].insn.scalar == xlen_t'(scalar_bits[i]), $sformatf(
            "vfwmaccbf16.vf scalar from %h is %h, got %h", boxed[i], scalar_bits[i],
            (index >= 0) ? sent_log[index].insn.scalar : '0));
    end

    // Check that the FP16 form at the same SEW keeps the FP16 substitute
    run1(opv(6'b111100, 1'b1, 5'd16, 5'd1, FVF, 5'd8), result, '0, '0, 64'hffff_ffff_3f80_0000);
    index = find_sent(UNIT_FMA, FMA_MACC);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h7e00,
          "vfwmacc.vf at e16 still substitutes 0x7e00");
    drain("after the BF16 fields");
  endtask

  // Scratch copies for a register read in two layouts
  task automatic test_bf16_copies();
    report_t result;
    int vl;
    int first;
    int last;
    bit in_place;
    $display("dispatch: BF16 overlaps through scratch copies");
    setvl(8, 16, 0, vl);

    // Copy v9, an e16 source and the upper half of the e32 accumulator
    run1(vle(16, 9), result);
    first = sent_log.size();
    run1(vfwmaccbf16_vv(8, 1, 9), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE, "vfwmaccbf16.vv v8, v1, v9 after vle16.v v9 completes");
    check(last > first && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 9 && sent_log[first].insn.vd.base == NUM_VREGS
          && sent_log[first].insn.dst_layout == LAYOUT_E16,
          "vfwmaccbf16.vv copies v9 into the first scratch slot at e16");
    in_place = 1'b0;
    for (int i = first + 1; i < last; i++) begin
      if (sent_log[i].insn.op == XLN_RESHUFFLE && sent_log[i].insn.vd.base == 9
          && sent_log[i].insn.dst_layout == LAYOUT_E32) begin
        in_place = 1'b1;
      end
    end
    check(in_place, "v9 is reshuffled to e32 in place after its copy");
    check(last > first && sent_log[last].insn.unit == UNIT_FMA
          && sent_log[last].insn.op == FMA_WMACC_BF16 && sent_log[last].insn.vs2.base == NUM_VREGS
          && sent_log[last].insn.vs1.base == 1 && sent_log[last].insn.vd.base == 8,
          "vfwmaccbf16.vv reads vs2 from the copy and accumulates in v8");

    // Share one copy between identical sources
    run1(vle(16, 9), result);
    first = sent_log.size();
    run1(vfwmaccbf16_vv(8, 9, 9), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last > first && sent_log[last].insn.op == FMA_WMACC_BF16
          && sent_log[last].insn.vs2.base == NUM_VREGS && sent_log[last].insn.vs1.base == NUM_VREGS,
          "vfwmaccbf16.vv v8, v9, v9 reads both sources from one copy");

    // Copy the source in the highest register
    run1(vle(16, 31), result);
    first = sent_log.size();
    run1(vfwmaccbf16_vf(30, 1, 31), result, '0, '0, 64'hffff_ffff_ffff_3f80);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last > first && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 31 && sent_log[first].insn.vd.base == NUM_VREGS,
          "vfwmaccbf16.vf v30, v31 copies v31");
    check(last > first && sent_log[last].insn.op == FMA_WMACC_BF16
          && sent_log[last].insn.vs2.base == NUM_VREGS && sent_log[last].insn.vd.base == 30
          && sent_log[last].insn.scalar == 64'h3f80,
          "vfwmaccbf16.vf v30, v31 reads the copy");

    // Copy the source of the widening convert
    run1(vle(16, 31), result);
    first = sent_log.size();
    run1(vfwcvtbf16(30, 31), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last > first && sent_log[last].insn.op == FPU_CVT_BF16
          && sent_log[last].insn.vs2.base == NUM_VREGS && sent_log[last].insn.vd.base == 30,
          "vfwcvtbf16.f.f.v v30, v31 reads its source from a copy");
    drain("after the BF16 copies");
  endtask

  // Random BF16 encodings against the rule of their FP16 counterparts
  task automatic run_bf16_sweep();
    report_t result;
    xlen_t vtype_value;
    xlen_t avl;
    logic [63:0] ref_vtype;
    int unsigned ref_vl;
    logic [63:0] old_vtype;
    int unsigned old_vl;
    logic [31:0] word;
    logic [2:0] frm_value;
    int unsigned vstart_value;
    bit ref_legal;
    int mismatch;
    int legal_count;
    $display("dispatch: BF16 encoding sweep");
    mismatch = 0;
    legal_count = 0;
    frm_value = 3'd0;
    csr_write(CSR_FRM, 0);
    run1(vsetvl(5'd1, 5'd2, 5'd3), result, 64'd0, 64'h8000_0000_0000_0000);
    ref_vtype = 64'h8000_0000_0000_0000;
    ref_vl = 0;
    for (int i = 0; i < Bf16SweepCount; i++) begin
      // Set vtype, mostly at SEW 16
      vtype_value = pick_vtype();
      if ($urandom_range(3) != 0) begin
        vtype_value[5:3] = 3'b001;
      end
      avl = xlen_t'($urandom_range(300));
      old_vtype = ref_vtype;
      old_vl = ref_vl;
      run1(vsetvl(5'd1, 5'd2, 5'd3), result, avl, vtype_value);
      spw_ref_pkg::vsetvl_exec(vsetvl(5'd1, 5'd2, 5'd3), avl, vtype_value, old_vtype, old_vl,
                               ref_vtype, ref_vl);

      // Change frm and vstart now and then
      if ($urandom_range(7) == 0) begin
        frm_value = 3'($urandom_range(7));
        csr_write(CSR_FRM, xlen_t'(frm_value));
      end
      vstart_value = ($urandom_range(3) == 0) ? $urandom_range(1, 300) : 0;
      if (vstart_value != 0) begin
        csr_write(CSR_VSTART, xlen_t'(vstart_value));
      end

      // Pick one of the four forms with random registers and mask
      case ($urandom_range(3))
        0: word = vfwcvtbf16(pick_reg(), pick_reg(), 1'($urandom_range(1)));
        1: word = vfncvtbf16(pick_reg(), pick_reg(), 1'($urandom_range(1)));
        2: word = vfwmaccbf16_vv(pick_reg(), pick_reg(), pick_reg(), 1'($urandom_range(1)));
        default: word = vfwmaccbf16_vf(pick_reg(), $urandom_range(31), pick_reg(),
                                       1'($urandom_range(1)));
      endcase
      run1(word, result, '0, '0, {$urandom(), $urandom()});
      ref_legal = expected_legal(word, ref_vtype, ref_vl, vstart_value, frm_value);
      legal_count += int'(ref_legal);
      if (probe_insn != word || probe_legal != ref_legal
          || (result.status == RPT_ILLEGAL) != !ref_legal) begin
        mismatch++;
        if (mismatch <= 20) begin
          $display("bf16 sweep: %08h at vtype %h vl %0d vstart %0d frm %0d: check %0d, report %0d, expected legal %0d",
                   word, ref_vtype, ref_vl, vstart_value, frm_value, probe_legal, result.status,
                   ref_legal);
        end
      end
      if (vstart_value != 0 && result.status == RPT_ILLEGAL) begin
        csr_write(CSR_VSTART, 0);
      end
      if (i % 5000 == 4999) begin
        $display("bf16 sweep: %0d of %0d encodings", i + 1, Bf16SweepCount);
      end
    end
    $display("bf16 sweep: %0d encodings, %0d expected legal", Bf16SweepCount, legal_count);
    check(legal_count > Bf16SweepCount / 20, $sformatf(
          "bf16 sweep: enough legal encodings, %0d", legal_count));
    check(mismatch == 0, $sformatf("bf16 sweep: %0d verdict mismatches", mismatch));
    csr_write(CSR_FRM, 0);
    drain("after the BF16 sweep");
  endtask

  task automatic run_bf16();
    test_bf16_legality();
    test_bf16_fields();
    test_bf16_copies();
    run_bf16_sweep();
  endtask

// Element-group crypto dispatch tests

  localparam int CryptoSweepCount = 20000;
  localparam int CryptoFormCount = 21;

  // Operand kinds of the forms
  localparam int CryptoVv = 0;
  localparam int CryptoVs = 1;
  localparam int CryptoVi = 2;
  localparam int CryptoThree = 3;

  typedef struct {
    string name;
    logic [5:0] funct6;
    logic [4:0] code;
    int operand;
    uop_code_t op;
    bit vd_source;
    int egs;
    bit sew64;
  } crypto_form_t;

  // Encodings of the element-group chapters and the operation each one is sent with
  function automatic crypto_form_t crypto_form(input int index);
    crypto_form_t form;
    case (index)
      0: form = '{"vaesef.vv", 6'b101000, 5'b00011, CryptoVv, XLN_AESEF_VV, 1, 4, 0};
      1: form = '{"vaesef.vs", 6'b101001, 5'b00011, CryptoVs, XLN_AESEF_VS, 1, 4, 0};
      2: form = '{"vaesem.vv", 6'b101000, 5'b00010, CryptoVv, XLN_AESEM_VV, 1, 4, 0};
      3: form = '{"vaesem.vs", 6'b101001, 5'b00010, CryptoVs, XLN_AESEM_VS, 1, 4, 0};
      4: form = '{"vaesdf.vv", 6'b101000, 5'b00001, CryptoVv, XLN_AESDF_VV, 1, 4, 0};
      5: form = '{"vaesdf.vs", 6'b101001, 5'b00001, CryptoVs, XLN_AESDF_VS, 1, 4, 0};
      6: form = '{"vaesdm.vv", 6'b101000, 5'b00000, CryptoVv, XLN_AESDM_VV, 1, 4, 0};
      7: form = '{"vaesdm.vs", 6'b101001, 5'b00000, CryptoVs, XLN_AESDM_VS, 1, 4, 0};
      8: form = '{"vaesz.vs", 6'b101001, 5'b00111, CryptoVs, XLN_AESZ_VS, 1, 4, 0};
      9: form = '{"vaeskf1.vi", 6'b100010, 5'd0, CryptoVi, XLN_AESKF1, 0, 4, 0};
      10: form = '{"vaeskf2.vi", 6'b101010, 5'd0, CryptoVi, XLN_AESKF2, 1, 4, 0};
      11: form = '{"vsha2ms.vv", 6'b101101, 5'd0, CryptoThree, XLN_SHA2MS, 1, 4, 1};
      12: form = '{"vsha2ch.vv", 6'b101110, 5'd0, CryptoThree, XLN_SHA2CH, 1, 4, 1};
      13: form = '{"vsha2cl.vv", 6'b101111, 5'd0, CryptoThree, XLN_SHA2CL, 1, 4, 1};
      14: form = '{"vghsh.vv", 6'b101100, 5'd0, CryptoThree, XLN_GHSH, 1, 4, 0};
      15: form = '{"vgmul.vv", 6'b101000, 5'b10001, CryptoVv, XLN_GMUL, 1, 4, 0};
      16: form = '{"vsm4k.vi", 6'b100001, 5'd0, CryptoVi, XLN_SM4K, 0, 4, 0};
      17: form = '{"vsm4r.vv", 6'b101000, 5'b10000, CryptoVv, XLN_SM4R_VV, 1, 4, 0};
      18: form = '{"vsm4r.vs", 6'b101001, 5'b10000, CryptoVs, XLN_SM4R_VS, 1, 4, 0};
      19: form = '{"vsm3me.vv", 6'b100000, 5'd0, CryptoThree, XLN_SM3ME, 0, 8, 0};
      default: form = '{"vsm3c.vi", 6'b101011, 5'd0, CryptoVi, XLN_SM3C, 1, 8, 0};
    endcase
    return form;
  endfunction

  // Encode one form, where source is vs1 or the round number
  function automatic logic [31:0] crypto_encode(input int index, input int vd, input int vs2,
                                                input int source, input bit vm = 1);
    crypto_form_t form;
    logic [4:0] field;
    form = crypto_form(index);
    field = (form.operand == CryptoVv || form.operand == CryptoVs) ? form.code : 5'(source);
    return {form.funct6, vm, 5'(vs2), field, MVV, 5'(vd), OP_VE};
  endfunction

  // Issue one legal form and check the fields that the sequencer receives
  task automatic check_crypto_fields(input int index, input int sew, input int lmul_code,
                                     input int vd, input int vs2, input int source,
                                     input int vl, input string what);
    report_t result;
    crypto_form_t form;
    vinsn_t sent;
    int count;
    int sew_code;
    int emul;
    bit fields_ok;
    form = crypto_form(index);
    sew_code = $clog2(sew) - 3;
    emul = lmul_log2_of(lmul_code);
    count = sent_log.size();
    run1(crypto_encode(index, vd, vs2, source), result);
    check(result.status == RPT_DONE && sent_log.size() > count, {form.name, " ", what,
                                                                 ": legal and sent"});
    if (sent_log.size() > count) begin
      sent = sent_log[sent_log.size()-1].insn;
      fields_ok = sent.unit == UNIT_XLANE && sent.op == form.op && sent.sew == ew_e'(sew_code)
          && sent.vd_is_src == form.vd_source && sent.vm && !sent.wide_dst && !sent.narrow
          && sent.vd.valid && sent.vd.base == preg_t'(vd) && sent.vd.eew == ew_e'(sew_code)
          && sent.vd.emul_log2 == 2'((emul > 0) ? emul : 0)
          && sent.vs2.valid && sent.vs2.base == preg_t'(vs2) && sent.vs2.eew == ew_e'(sew_code)
          && sent.vs2.emul_log2 == 2'((form.operand == CryptoVs || emul <= 0) ? 0 : emul)
          && sent.vs1.valid == (form.operand == CryptoThree)
          && (form.operand != CryptoThree || sent.vs1.base == preg_t'(source))
          && sent.scalar_op == (form.operand == CryptoVi)
          && (form.operand != CryptoVi || sent.scalar == xlen_t'(source))
          && sent.vl == vl_t'(vl);
      check(fields_ok, $sformatf(
            "%s %s: op %0d unit %0d vd_is_src %0d vs2 emul %0d vs1 %0d scalar %h", form.name,
            what, sent.op, sent.unit, sent.vd_is_src, sent.vs2.emul_log2, sent.vs1.valid,
            sent.scalar));
    end
  endtask

  // Every form legal at e32 m1 and at m4 with its largest group pattern
  task automatic test_crypto_forms();
    int vl;
    crypto_form_t form;
    $display("dispatch: element-group forms");
    reset_dut();
    wait_cycles(2);
    for (int index = 0; index < CryptoFormCount; index++) begin
      form = crypto_form(index);
      setvl(16, 32, 0, vl);
      check_crypto_fields(index, 32, 0, 8, 16, 24, vl, "e32 m1");
      setvl(64, 32, 2, vl);
      check_crypto_fields(index, 32, 2, 8, (form.operand == CryptoVs) ? 13 : 16, 24, vl,
                          "e32 m4");
      if (form.sew64) begin
        setvl(8, 64, 1, vl);
        check_crypto_fields(index, 64, 1, 8, 12, 14, vl, "e64 m2");
      end
    end

    // Round numbers reach the scalar unchanged, out of range ones included
    setvl(16, 32, 0, vl);
    check_crypto_fields(9, 32, 0, 4, 8, 0, vl, "round 0");
    check_crypto_fields(9, 32, 0, 4, 8, 31, vl, "round 31");
    check_crypto_fields(10, 32, 0, 4, 8, 15, vl, "round 15");
    check_crypto_fields(16, 32, 0, 4, 8, 9, vl, "round 9");
    check_crypto_fields(20, 32, 0, 4, 8, 31, vl, "round 31");

    // Keep vd equal to a source where the form allows it
    check_crypto_fields(2, 32, 0, 8, 8, 0, vl, "vd equal to vs2");
    check_crypto_fields(14, 32, 0, 8, 8, 8, vl, "vd equal to vs2 and vs1");
    check_crypto_fields(19, 32, 0, 8, 16, 8, vl, "vd equal to vs1");
    setvl(128, 32, 3, vl);
    check_crypto_fields(3, 32, 3, 16, 1, 0, vl, "e32 m8 with the key in v1");
    check_crypto_fields(8, 32, 3, 0, 31, 0, vl, "e32 m8 with the key in v31");
    setvl(8, 32, 7, vl);
    check_crypto_fields(1, 32, 7, 3, 5, 0, vl, "e32 mf2");
    drain("after the element-group forms");
  endtask

  // Every reserved case of the element-group chapters
  task automatic test_crypto_reserved();
    int vl;
    crypto_form_t form;
    int lmul_codes[3] = '{0, 1, 7};
    $display("dispatch: element-group reserved cases");
    reset_dut();
    wait_cycles(2);
    for (int index = 0; index < CryptoFormCount; index++) begin
      form = crypto_form(index);

      // Reject vm=0
      setvl(16, 32, 0, vl);
      expect_verdict(crypto_encode(index, 8, 16, 24, 1'b0), 0, {form.name, " with vm=0"});

      // Reject every SEW outside the form's list
      foreach (lmul_codes[i]) begin
        setvl(8, 8, lmul_codes[i], vl);
        expect_verdict(crypto_encode(index, 8, 16, 24), 0, {form.name, " at e8"});
        setvl(8, 16, lmul_codes[i], vl);
        expect_verdict(crypto_encode(index, 8, 16, 24), 0, {form.name, " at e16"});
      end
      setvl(8, 64, 0, vl);
      expect_verdict(crypto_encode(index, 8, 16, 24), form.sew64, {form.name, " at e64"});

      // Reject vl and vstart that are not multiples of EGS
      setvl(form.egs + 2, 32, 1, vl);
      check(vl == form.egs + 2, $sformatf("vl %0d at e32 m2", vl));
      expect_verdict(crypto_encode(index, 8, 16, 24), 0, $sformatf(
                     "%s at vl %0d", form.name, vl));
      setvl(16, 32, 1, vl);
      expect_verdict(crypto_encode(index, 8, 16, 24), 1, {form.name, " at vl 16"});
      csr_write(CSR_VSTART, 2);
      expect_verdict(crypto_encode(index, 8, 16, 24), 0, {form.name, " with vstart 2"});
      csr_write(CSR_VSTART, 0);
      csr_write(CSR_VSTART, 4);
      expect_verdict(crypto_encode(index, 8, 16, 24), form.egs == 4, {form.name,
                                                                      " with vstart 4"});
      csr_write(CSR_VSTART, 0);
      csr_write(CSR_VSTART, 8);
      expect_verdict(crypto_encode(index, 8, 16, 24), 1, {form.name, " with vstart 8"});

      // Apply the group alignment of LMUL 2 to vd and every vector source but a scalar group
      setvl(16, 32, 1, vl);
      expect_verdict(crypto_encode(index, 9, 16, 24), 0, {form.name, " with vd v9 at m2"});
      expect_verdict(crypto_encode(index, 8, 17, 24), form.operand == CryptoVs, {
                     form.name, " with vs2 v17 at m2"});
      if (form.operand == CryptoThree) begin
        expect_verdict(crypto_encode(index, 8, 16, 25), 0, {form.name, " with vs1 v25 at m2"});
      end

      // Check the overlap rules of the form
      expect_verdict(crypto_encode(index, 8, 9, 24), 0, {form.name,
                                                         " with vs2 v9 inside vd v8 at m2"});
      expect_verdict(crypto_encode(index, 8, 8, 24),
                     !(form.operand == CryptoVs || form.op == XLN_SM3ME || form.op == XLN_SM3C
                       || form.sew64), {form.name, " with vs2 equal to vd at m2"});
      if (form.operand == CryptoVs) begin
        expect_verdict(crypto_encode(index, 8, 10, 24), 1, {form.name, " with vs2 v10 past vd"});
      end
      if (form.operand == CryptoThree) begin
        expect_verdict(crypto_encode(index, 8, 16, 8), !form.sew64, {
                       form.name, " with vs1 equal to vd at m2"});
      end

      // Reject the form under vill
      setvl(8, 64, 7, vl);
      check(vl == 0, "e64 mf2 sets vill");
      expect_verdict(crypto_encode(index, 8, 16, 24), 0, {form.name, " under vill"});
    end

    // Reject the unused encodings of the shared funct6 values and other funct3
    setvl(16, 32, 0, vl);
    expect_verdict({6'b101000, 1'b1, 5'd16, 5'b00111, MVV, 5'd8, OP_VE}, 0, "vaesz.vv");
    expect_verdict({6'b101001, 1'b1, 5'd16, 5'b10001, MVV, 5'd8, OP_VE}, 0, "vgmul.vs");
    expect_verdict({6'b101000, 1'b1, 5'd16, 5'b00100, MVV, 5'd8, OP_VE}, 0,
                   "funct6 101000 with vs1 00100");
    expect_verdict({6'b101001, 1'b1, 5'd16, 5'b11111, MVV, 5'd8, OP_VE}, 0,
                   "funct6 101001 with vs1 11111");
    expect_verdict({6'b111111, 1'b1, 5'd16, 5'd24, MVV, 5'd8, OP_VE}, 0, "funct6 111111");
    expect_verdict({6'b000000, 1'b1, 5'd16, 5'd24, MVV, 5'd8, OP_VE}, 0, "funct6 000000");
    for (int f3 = 0; f3 < 8; f3++) begin
      if (3'(f3) != MVV) begin
        expect_verdict({6'b101101, 1'b1, 5'd16, 5'd24, 3'(f3), 5'd8, OP_VE}, 0, $sformatf(
                       "vsha2ms with funct3 %0d", f3));
        expect_verdict({6'b101001, 1'b1, 5'd16, 5'b00010, 3'(f3), 5'd8, OP_VE}, 0, $sformatf(
                       "vaesem.vs with funct3 %0d", f3));
      end
    end
    drain("after the element-group reserved cases");
  endtask

  // Reshuffle a key register whose tag was set by the instruction just ahead
  task automatic test_crypto_layout();
    report_t result;
    int vl;
    int first;
    int last;
    $display("dispatch: element-group layout tags");
    reset_dut();
    wait_cycles(2);

    // Tag v8 to v23 e32 first
    setvl(64, 32, 2, vl);
    for (int group = 8; group < 24; group += 4) begin
      run1(vle(32, group), result);
    end

    // Issue vle8.v v2 and vaesz.vs v8, v2 back to back at e32 m4
    first = sent_log.size();
    clear_reports();
    issue(vle(8, 2));
    issue(crypto_encode(8, 8, 2, 0));
    wait_reports(2, "vle8.v then vaesz.vs");
    drain("after vle8.v then vaesz.vs");
    last = sent_log.size() - 1;
    check(reports.size() == 2 && reports[1].status == RPT_DONE, "vaesz.vs after vle8.v is legal");
    check(last == first + 2 && find_reshuffle(first, last, 2, LAYOUT_E8, LAYOUT_E32) == first + 1,
          $sformatf("v2 alone is reshuffled from e8 to e32 between the two, %0d sent",
                    last - first + 1));
    check(sent_log[last].insn.op == XLN_AESZ_VS && sent_log[last].insn.vs2.base == 2,
          "vaesz.vs follows the reshuffle");

    // Reshuffle every register of a .vv source group loaded at e8, and nothing at e32
    setvl(64, 8, 0, vl);
    run1(vle(8, 16), result);
    setvl(64, 32, 2, vl);
    first = sent_log.size();
    run1(crypto_encode(2, 8, 16, 0), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last == first + 1
          && find_reshuffle(first, last, 16, LAYOUT_E8, LAYOUT_E32) == first,
          "vaesem.vv v8, v16 at m4 reshuffles only v16, the one register loaded at e8");
    first = sent_log.size();
    run1(crypto_encode(2, 8, 16, 0), result);
    check(result.status == RPT_DONE && sent_log.size() == first + 1,
          "a second vaesem.vv reads v16 in place");

    // Write vd in the e32 layout, so that an e32 reader takes it in place
    first = sent_log.size();
    run1(crypto_encode(2, 16, 8, 0), result);
    check(result.status == RPT_DONE && sent_log.size() == first + 1,
          "vaesem.vv v16, v8 reads the crypto result in place");
    drain("after the element-group layout cases");
  endtask

  // Sweep OP-VE encodings against the reference model
  task automatic test_crypto_sweep();
`ifdef SPW_HAVE_REF
    report_t result;
    logic [63:0] ref_vtype;
    int unsigned ref_vl;
    int unsigned vstart_value;
    logic [31:0] word;
    logic [10:0] vtype_value;
    int vl;
    bit ref_legal;
    int mismatch;
    int legal_count;
    int sew_choice[4] = '{8, 16, 32, 64};
    $display("dispatch: OP-VE sweep of %0d encodings", CryptoSweepCount);
    reset_dut();
    wait_cycles(2);
    mismatch = 0;
    legal_count = 0;
    for (int i = 0; i < CryptoSweepCount; i++) begin
      // Mostly SEW 32 and 64, with vl and vstart often multiples of 4
      vtype_value = vtypei(($urandom_range(3) == 0) ? sew_choice[$urandom_range(3)] :
                           sew_choice[2 + $urandom_range(1)], $urandom_range(7));
      run1(vsetvli(5'd1, 5'd2, vtype_value), result, xlen_t'(4 * $urandom_range(40)
                                                             + (($urandom_range(3) == 0) ?
                                                                $urandom_range(3) : 0)));
      vl = int'(result.result);
      csr_read(CSR_VTYPE, ref_vtype);
      ref_vl = vl;
      vstart_value = ($urandom_range(1) == 0) ? 0 : 4 * $urandom_range(40)
          + (($urandom_range(3) == 0) ? $urandom_range(3) : 0);
      if (vstart_value != 0) begin
        csr_write(CSR_VSTART, xlen_t'(vstart_value));
      end

      // Draw a form, then disturb a field now and then
      word = crypto_encode($urandom_range(CryptoFormCount - 1), $urandom_range(31),
                           $urandom_range(31), $urandom_range(31));
      if ($urandom_range(15) == 0) word[25] = 1'b0;
      if ($urandom_range(15) == 0) word[14:12] = 3'($urandom_range(7));
      if ($urandom_range(15) == 0) word[31:26] = 6'($urandom_range(63));
      if ($urandom_range(15) == 0) word[19:15] = 5'($urandom_range(31));
      run1(word, result);
      ref_legal = spw_ref_pkg::legal(word, ref_vtype, ref_vl, vstart_value, 3'd0);
      legal_count += int'(ref_legal);
      if ((result.status == RPT_ILLEGAL) != !ref_legal || probe_insn != word
          || probe_legal != ref_legal) begin
        mismatch++;
        if (mismatch <= 20) begin
          $display("sweep: %08h at vtype %h vl %0d vstart %0d: report %0d, reference legal %0d",
                   word, ref_vtype, ref_vl, vstart_value, result.status, ref_legal);
        end
      end
      if (vstart_value != 0 && result.status == RPT_ILLEGAL) begin
        csr_write(CSR_VSTART, 0);
      end
    end
    $display("sweep: %0d OP-VE encodings compared, %0d legal by the reference", CryptoSweepCount,
             legal_count);
    check(mismatch == 0, $sformatf("sweep: %0d OP-VE verdict mismatches", mismatch));
    check(legal_count > CryptoSweepCount / 20, $sformatf(
          "sweep: only %0d legal OP-VE encodings", legal_count));
    drain("after the OP-VE sweep");
`else
    check(0, "sweep: reference model dv/ref/spw_ref_pkg.sv not found");
`endif
  endtask

  task automatic run_crypto();
    test_crypto_forms();
    test_crypto_reserved();
    test_crypto_layout();
    test_crypto_sweep();
  endtask

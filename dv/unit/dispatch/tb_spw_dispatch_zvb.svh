// Zvbb and Zvbc dispatch tests

  localparam int ZvbSweepCount = 20000;
  localparam int ZvbFormCount = 20;

  // Operand kinds of the forms
  localparam int ZvbVector = 0;
  localparam int ZvbScalar = 1;
  localparam int ZvbImmediate = 2;
  localparam int ZvbUnary = 3;

  typedef struct {
    string name;
    logic [5:0] funct6;
    logic [2:0] funct3;
    logic [4:0] unary_code;
    int operand;
    uop_code_t op;
    bit wide;
    bit sew64_only;
  } zvb_form_t;

  // Encodings of the Zvbb and Zvbc chapters and the operation each one is sent with
  function automatic zvb_form_t zvb_form(input int index);
    zvb_form_t form;
    case (index)
      0: form = '{"vandn.vv", 6'b000001, IVV, 5'd0, ZvbVector, INT_ANDN, 0, 0};
      1: form = '{"vandn.vx", 6'b000001, IVX, 5'd0, ZvbScalar, INT_ANDN, 0, 0};
      2: form = '{"vbrev.v", 6'b010010, MVV, 5'b01010, ZvbUnary, INT_BREV, 0, 0};
      3: form = '{"vbrev8.v", 6'b010010, MVV, 5'b01000, ZvbUnary, INT_BREV8, 0, 0};
      4: form = '{"vrev8.v", 6'b010010, MVV, 5'b01001, ZvbUnary, INT_REV8, 0, 0};
      5: form = '{"vclz.v", 6'b010010, MVV, 5'b01100, ZvbUnary, INT_CLZ, 0, 0};
      6: form = '{"vctz.v", 6'b010010, MVV, 5'b01101, ZvbUnary, INT_CTZ, 0, 0};
      7: form = '{"vcpop.v", 6'b010010, MVV, 5'b01110, ZvbUnary, INT_CPOP, 0, 0};
      8: form = '{"vrol.vv", 6'b010101, IVV, 5'd0, ZvbVector, INT_ROL, 0, 0};
      9: form = '{"vrol.vx", 6'b010101, IVX, 5'd0, ZvbScalar, INT_ROL, 0, 0};
      10: form = '{"vror.vv", 6'b010100, IVV, 5'd0, ZvbVector, INT_ROR, 0, 0};
      11: form = '{"vror.vx", 6'b010100, IVX, 5'd0, ZvbScalar, INT_ROR, 0, 0};
      12: form = '{"vror.vi", 6'b010100, IVI, 5'd0, ZvbImmediate, INT_ROR, 0, 0};
      13: form = '{"vwsll.vv", 6'b110101, IVV, 5'd0, ZvbVector, INT_WSLL, 1, 0};
      14: form = '{"vwsll.vx", 6'b110101, IVX, 5'd0, ZvbScalar, INT_WSLL, 1, 0};
      15: form = '{"vwsll.vi", 6'b110101, IVI, 5'd0, ZvbImmediate, INT_WSLL, 1, 0};
      16: form = '{"vclmul.vv", 6'b001100, MVV, 5'd0, ZvbVector, INT_CLMUL, 0, 1};
      17: form = '{"vclmul.vx", 6'b001100, MVX, 5'd0, ZvbScalar, INT_CLMUL, 0, 1};
      18: form = '{"vclmulh.vv", 6'b001101, MVV, 5'd0, ZvbVector, INT_CLMULH, 0, 1};
      default: form = '{"vclmulh.vx", 6'b001101, MVX, 5'd0, ZvbScalar, INT_CLMULH, 0, 1};
    endcase
    return form;
  endfunction

  // Encode one form, where source is vs1, the rs1 number or the immediate
  // Bit 5 of the vror.vi immediate sits in bit 0 of funct6.
  function automatic logic [31:0] zvb_encode(input int index, input int vd, input int vs2,
                                             input int source, input bit vm = 1);
    zvb_form_t form;
    logic [5:0] funct6;
    logic [4:0] field;
    form = zvb_form(index);
    funct6 = form.funct6;
    field = (form.operand == ZvbUnary) ? form.unary_code : 5'(source);
    if (form.name == "vror.vi") begin
      funct6[0] = source[5];
    end
    return opv(funct6, vm, 5'(vs2), field, form.funct3, 5'(vd));
  endfunction

  // Scalar the integer unit must receive
  function automatic xlen_t zvb_scalar(input int index, input int source, input xlen_t rs1);
    zvb_form_t form;
    form = zvb_form(index);
    if (form.operand == ZvbScalar) return rs1;
    if (form.operand != ZvbImmediate) return '0;
    return (form.name == "vror.vi") ? xlen_t'(source[5:0]) : xlen_t'(source[4:0]);
  endfunction

  // Legality of a form at a supported vtype, from the SEW rules of the two chapters
  function automatic bit zvb_sew_legal(input int index, input int sew, input int lmul_code);
    zvb_form_t form;
    form = zvb_form(index);
    if (form.sew64_only && sew != 64) return 0;
    if (form.wide && (sew == 64 || lmul_code == 3)) return 0;
    return 1;
  endfunction

  // Whether SEW and an LMUL code form a supported vtype
  function automatic bit vtype_supported(input int sew, input int lmul_code);
    case (lmul_code)
      4: return 0;
      5: return sew <= 8;
      6: return sew <= 16;
      7: return sew <= 32;
      default: return 1;
    endcase
  endfunction

  function automatic int lmul_log2_of(input int lmul_code);
    return (lmul_code < 4) ? lmul_code : lmul_code - 8;
  endfunction

  // Issue one legal form and check every field that the sequencer receives
  task automatic check_zvb_fields(input int index, input int sew, input int lmul_code,
                                  input int vd, input int vs2, input int source, input bit vm,
                                  input xlen_t rs1, input int vl, input string what);
    report_t result;
    zvb_form_t form;
    vinsn_t sent;
    int count;
    int sew_code;
    int vd_emul;
    bit fields_ok;
    form = zvb_form(index);
    sew_code = $clog2(sew) - 3;
    vd_emul = lmul_log2_of(lmul_code) + int'(form.wide);
    count = sent_log.size();
    run1(zvb_encode(index, vd, vs2, source, vm), result, rs1);
    check(result.status == RPT_DONE && sent_log.size() > count, {form.name, " ", what,
                                                                 ": legal and sent"});
    if (sent_log.size() > count) begin
      sent = sent_log[sent_log.size()-1].insn;
      fields_ok = sent.unit == UNIT_INT && sent.op == form.op && sent.sew == ew_e'(sew_code)
          && sent.wide_dst == form.wide && !sent.wide_vs2 && !sent.narrow && sent.ext_ratio == 0
          && !sent.mask_dst && !sent.fold && !sent.vd_is_src && sent.nf == 0 && sent.vm == vm
          && sent.vd.valid && sent.vd.base == preg_t'(vd) && !sent.vd.mask_layout
          && sent.vd.eew == ew_e'(sew_code + int'(form.wide))
          && sent.vd.emul_log2 == 2'((vd_emul > 0) ? vd_emul : 0)
          && sent.vs2.valid && sent.vs2.base == preg_t'(vs2) && sent.vs2.eew == ew_e'(sew_code)
          && !sent.vs2.mask_layout
          && sent.vs1.valid == (form.operand == ZvbVector)
          && (form.operand != ZvbVector
              || (sent.vs1.base == preg_t'(source) && sent.vs1.eew == ew_e'(sew_code)))
          && sent.scalar_op == (form.operand == ZvbScalar || form.operand == ZvbImmediate)
          && sent.scalar == zvb_scalar(index, source, rs1)
          && sent.vl == vl_t'(vl) && sent.evl == vl_t'(vl);
      check(fields_ok, $sformatf(
            "%s %s: op %0d unit %0d wide %0d vd e%0d vs1 %0d scalar %h, expected op %0d scalar %h",
            form.name, what, sent.op, sent.unit, sent.wide_dst, 8 << sent.vd.eew, sent.vs1.valid,
            sent.scalar, form.op, zvb_scalar(index, source, rs1)));
    end
  endtask

  // Every form at every SEW, unmasked and masked
  task automatic test_zvb_forms();
    int vl;
    xlen_t rs1;
    int source;
    zvb_form_t form;
    $display("dispatch: Zvbb and Zvbc operation codes, flags and scalars at every SEW");
    rs1 = 64'h8765_4321_fedc_ba98;
    for (int sew = 8; sew <= 64; sew *= 2) begin
      setvl(8, sew, 0, vl);
      for (int index = 0; index < ZvbFormCount; index++) begin
        form = zvb_form(index);
        source = (form.operand == ZvbVector) ? 24 :
                 (form.operand == ZvbScalar) ? 7 :
                 (form.name == "vror.vi") ? 45 : 29;
        if (zvb_sew_legal(index, sew, 0)) begin
          check_zvb_fields(index, sew, 0, 8, 16, source, 1'b1, rs1, vl, $sformatf("at e%0d", sew));
          check_zvb_fields(index, sew, 0, 4, 16, source, 1'b0, ~rs1, vl, $sformatf(
                           "masked at e%0d", sew));
        end else begin
          expect_verdict(zvb_encode(index, 8, 16, source), 0, $sformatf(
                         "%s at e%0d", form.name, sew), rs1);
          expect_verdict(zvb_encode(index, 4, 16, source, 1'b0), 0, $sformatf(
                         "masked %s at e%0d", form.name, sew), rs1);
        end
      end
    end

    // Check both halves of the vror.vi immediate and a zero-extended vwsll.vi immediate
    setvl(8, 64, 0, vl);
    check_zvb_fields(12, 64, 0, 8, 16, 13, 1'b1, '0, vl, "immediate 13, bit 5 clear");
    check_zvb_fields(12, 64, 0, 8, 16, 63, 1'b1, '0, vl, "immediate 63");
    check_zvb_fields(12, 64, 0, 8, 16, 32, 1'b1, '0, vl, "immediate 32");
    setvl(8, 32, 0, vl);
    check_zvb_fields(15, 32, 0, 8, 16, 31, 1'b1, '0, vl, "immediate 31 not sign-extended");
    check_zvb_fields(15, 32, 0, 8, 16, 16, 1'b1, '0, vl, "immediate 16 not sign-extended");
    drain("after the Zvbb and Zvbc forms");
  endtask

  // Reserved encodings beside the new ones, vill, LMUL, alignment and masks
  task automatic test_zvb_reserved();
    int vl;
    int lmul_codes[7] = '{0, 1, 2, 3, 7, 6, 5};
    logic [4:0] unused_unary[6] = '{5'b01011, 5'b01111, 5'b00000, 5'b00001, 5'b10000, 5'b11110};
    $display("dispatch: Zvbb and Zvbc reserved encodings and group rules");

    // Check encodings the chapters leave unused
    for (int sew = 8; sew <= 64; sew *= 2) begin
      setvl(8, sew, 0, vl);
      expect_verdict(opv(6'b000001, 1'b1, 5'd16, 5'd3, IVI, 5'd8), 0, $sformatf(
                     "OPIVI funct6 000001 (no vandn.vi) at e%0d", sew));
      foreach (unused_unary[i]) begin
        expect_verdict(opv(6'b010010, 1'b1, 5'd16, unused_unary[i], MVV, 5'd8), 0, $sformatf(
                       "VXUNARY0 vs1 %b at e%0d", unused_unary[i], sew));
      end
      expect_verdict(opv(6'b010010, 1'b1, 5'd16, 5'b01010, MVX, 5'd8), 0, $sformatf(
                     "OPMVX funct6 010010 at e%0d", sew));
      expect_verdict(opv(6'b010010, 1'b1, 5'd16, 5'b01110, MVX, 5'd8), 0, $sformatf(
                     "OPMVX funct6 010010 with rs1 01110 at e%0d", sew));
    end

    // Check every LMUL, with vclmul only at e64 and vwsll only below e64 and LMUL 8
    for (int sew = 8; sew <= 64; sew *= 2) begin
      foreach (lmul_codes[i]) begin
        setvl(8, sew, lmul_codes[i], vl);
        for (int index = 0; index < ZvbFormCount; index++) begin
          expect_verdict(zvb_encode(index, 0, 16, 8), vtype_supported(sew, lmul_codes[i])
                         && zvb_sew_legal(index, sew, lmul_codes[i]), $sformatf(
                         "%s v0, v16, v8 at e%0d lmul code %0d", zvb_form(index).name, sew,
                         lmul_codes[i]));
        end
      end
    end

    // Check vill
    setvl(8, 64, 7, vl);
    check(vl == 0, "e64 mf2 sets vill");
    for (int index = 0; index < ZvbFormCount; index++) begin
      expect_verdict(zvb_encode(index, 8, 16, 24), 0, {zvb_form(index).name, " under vill"});
    end

    // Check group alignment of the single-width forms at m4
    setvl(8, 64, 2, vl);
    for (int index = 0; index < ZvbFormCount; index++) begin
      if (!zvb_form(index).wide) begin
        expect_verdict(zvb_encode(index, 10, 16, 24), 0, {zvb_form(index).name,
                                                          " destination v10 at m4"});
        expect_verdict(zvb_encode(index, 8, 18, 24), 0, {zvb_form(index).name,
                                                         " source v18 at m4"});
        expect_verdict(zvb_encode(index, 28, 16, 24), 1, {zvb_form(index).name,
                                                          " v28, v16 at m4"});
      end
    end
    expect_verdict(zvb_encode(0, 8, 16, 26), 0, "vandn.vv vs1 v26 at m4");
    expect_verdict(zvb_encode(16, 8, 16, 26), 0, "vclmul.vv vs1 v26 at m4");
    expect_verdict(zvb_encode(16, 8, 8, 8), 1, "vclmul.vv v8, v8, v8 at m4");

    // Check masked writes to v0
    setvl(8, 64, 0, vl);
    for (int index = 0; index < ZvbFormCount; index++) begin
      if (!zvb_form(index).wide) begin
        expect_verdict(zvb_encode(index, 0, 16, 24, 1'b0), 0, {zvb_form(index).name,
                                                               " masked into v0"});
        expect_verdict(zvb_encode(index, 0, 16, 24, 1'b1), 1, {zvb_form(index).name,
                                                               " unmasked into v0"});
      end
    end
    drain("after the Zvbb and Zvbc reserved cases");
  endtask

  // Widening rules of vwsll, which are those of vwaddu
  task automatic test_zvb_vwsll();
    int vl;
    $display("dispatch: vwsll widening groups and overlaps");
    for (int index = 13; index <= 15; index++) begin
      string name;
      bit vector;
      name = zvb_form(index).name;
      vector = (zvb_form(index).operand == ZvbVector);

      // Check destination alignment to twice LMUL
      setvl(8, 16, 0, vl);
      expect_verdict(zvb_encode(index, 9, 16, 24), 0, {name, " destination v9 at m1"});
      expect_verdict(zvb_encode(index, 30, 16, 24), 1, {name, " destination v30 at m1"});
      setvl(8, 16, 1, vl);
      expect_verdict(zvb_encode(index, 10, 16, 24), 0, {name, " destination v10 at m2"});
      expect_verdict(zvb_encode(index, 28, 16, 24), 1, {name, " destination v28 at m2"});
      expect_verdict(zvb_encode(index, 8, 17, 24), 0, {name, " source v17 at m2"});
      expect_verdict(zvb_encode(index, 12, 16, 24), 1, {name, " v12, v16 at m2"});
      setvl(8, 8, 2, vl);
      expect_verdict(zvb_encode(index, 12, 16, 24), 0, {name, " destination v12 at m4"});
      expect_verdict(zvb_encode(index, 8, 16, 24), 1, {name, " v8, v16 at m4"});
      expect_verdict(zvb_encode(index, 24, 16, 8), 1, {name, " destination v24 at m4"});
      setvl(8, 32, 7, vl);
      expect_verdict(zvb_encode(index, 9, 16, 24), 1, {name, " destination v9 at mf2"});

      // Check source and destination overlaps at m1
      setvl(8, 16, 0, vl);
      expect_verdict(zvb_encode(index, 8, 9, 2), 1, {name, " vs2 in the highest register"});
      expect_verdict(zvb_encode(index, 8, 8, 2), 0, {name, " vs2 in the lowest register"});
      expect_verdict(zvb_encode(index, 30, 31, 2), 1, {name, " vs2 v31 in the highest register"});
      expect_verdict(zvb_encode(index, 30, 30, 2), 0, {name, " vs2 v30 under v30"});
      if (vector) begin
        expect_verdict(zvb_encode(index, 8, 2, 9), 1, {name, " vs1 in the highest register"});
        expect_verdict(zvb_encode(index, 8, 2, 8), 0, {name, " vs1 in the lowest register"});
        expect_verdict(zvb_encode(index, 8, 9, 9), 1, {name, " v8, v9, v9"});
        expect_verdict(zvb_encode(index, 8, 9, 8), 0, {name, " v8, v9, v8"});
      end

      // Check overlaps at m2 and m4
      setvl(8, 16, 1, vl);
      expect_verdict(zvb_encode(index, 8, 10, 4), 1, {name, " vs2 in the highest half at m2"});
      expect_verdict(zvb_encode(index, 8, 8, 4), 0, {name, " vs2 in the lowest half at m2"});
      if (vector) begin
        expect_verdict(zvb_encode(index, 8, 4, 10), 1, {name, " vs1 in the highest half at m2"});
        expect_verdict(zvb_encode(index, 8, 4, 8), 0, {name, " vs1 in the lowest half at m2"});
        expect_verdict(zvb_encode(index, 8, 4, 6), 1, {name, " vs1 beside the group at m2"});
      end
      setvl(8, 8, 2, vl);
      expect_verdict(zvb_encode(index, 16, 20, 4), 1, {name, " vs2 in the highest half at m4"});
      expect_verdict(zvb_encode(index, 16, 16, 4), 0, {name, " vs2 in the lowest half at m4"});
      if (vector) begin
        expect_verdict(zvb_encode(index, 16, 4, 20), 1, {name, " vs1 in the highest half at m4"});
        expect_verdict(zvb_encode(index, 16, 4, 16), 0, {name, " vs1 in the lowest half at m4"});
      end

      // Check fractional sources, which may not overlap at all
      setvl(8, 16, 7, vl);
      expect_verdict(zvb_encode(index, 8, 8, 4), 0, {name, " vs2 under the destination at mf2"});
      expect_verdict(zvb_encode(index, 8, 9, 4), 1, {name, " vs2 beside the destination at mf2"});
      if (vector) begin
        expect_verdict(zvb_encode(index, 8, 4, 8), 0, {name, " vs1 under the destination at mf2"});
      end

      // Check masked writes to v0
      setvl(8, 16, 0, vl);
      expect_verdict(zvb_encode(index, 0, 8, 4, 1'b0), 0, {name, " masked into v0"});
      expect_verdict(zvb_encode(index, 2, 8, 4, 1'b0), 1, {name, " masked into v2"});
      expect_verdict(zvb_encode(index, 0, 8, 4, 1'b1), 1, {name, " unmasked into v0"});
    end

    // Check the widened groups the sequencer receives
    setvl(8, 32, 2, vl);
    check_zvb_fields(13, 32, 2, 16, 8, 12, 1'b1, '0, vl, "at e32 m4");
    setvl(8, 8, 6, vl);
    check_zvb_fields(14, 8, 6, 3, 8, 5, 1'b0, 64'h41, vl, "at e8 mf4");
    drain("after the vwsll rules");
  endtask

  // vl of zero, vstart inside and past vl
  task automatic test_zvb_vl_vstart();
    report_t result;
    int vl;
    int count;
    $display("dispatch: Zvbb and Zvbc at vl 0 and with vstart");
    setvl(0, 64, 0, vl);
    check(vl == 0, "vsetvli avl 0 at e64");
    for (int index = 0; index < ZvbFormCount; index++) begin
      expect_verdict(zvb_encode(index, 8, 16, 24), zvb_sew_legal(index, 64, 0), {
                     zvb_form(index).name, " at vl 0"});
    end
    setvl(8, 32, 0, vl);
    csr_write(CSR_VSTART, 3);
    count = sent_log.size();
    run1(zvb_encode(13, 8, 16, 24), result);
    check(result.status == RPT_DONE && sent_log.size() > count
          && sent_log[sent_log.size()-1].insn.vstart == 3, "vwsll.vv with vstart 3 keeps it");
    csr_write(CSR_VSTART, 20);
    count = sent_log.size();
    run1(zvb_encode(5, 8, 16, 0), result);
    check(result.status == RPT_DONE && sent_log.size() > count
          && sent_log[sent_log.size()-1].insn.vstart == 20,
          "vclz.v with vstart 20 past vl 8 is sent with its vstart");
    count = sent_log.size();
    run1(zvb_encode(0, 8, 16, 24), result);
    check(result.status == RPT_DONE && sent_log.size() > count
          && sent_log[sent_log.size()-1].insn.vstart == 0, "vstart is 0 after a Zvbb instruction");
    setvl(8, 32, 0, vl);
    csr_write(CSR_VSTART, 5);
    expect_verdict(zvb_encode(16, 8, 16, 24), 0, "vclmul.vv at e32 with vstart 5");
    count = sent_log.size();
    run1(zvb_encode(0, 8, 16, 24), result);
    check(result.status == RPT_DONE && sent_log.size() > count
          && sent_log[sent_log.size()-1].insn.vstart == 5,
          "an illegal vclmul.vv leaves vstart 5 for the next instruction");
    drain("after the vl and vstart cases");
  endtask

  // Index of the reshuffle of a register between two sent entries, or -1
  function automatic int find_reshuffle(input int first, input int last, input int register,
                                        input layout_e from_layout, input layout_e to_layout);
    for (int i = first; i < last; i++) begin
      if (sent_log[i].insn.op == XLN_RESHUFFLE && sent_log[i].insn.vd.base == preg_t'(register)
          && sent_log[i].insn.vs2.base == preg_t'(register)
          && sent_log[i].insn.src_layout == from_layout
          && sent_log[i].insn.dst_layout == to_layout) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Layout tags of Zvbb and Zvbc sources and destinations
  task automatic test_zvb_layout();
    report_t result;
    int vl;
    int first;
    int last;
    vinsn_t sent;
    $display("dispatch: Zvbb and Zvbc layout tags and reshuffles");
    reset_dut();
    wait_cycles(2);

    // Reshuffle a source loaded at e32 and a partly written e8 destination for vbrev.v at e16
    setvl(16, 32, 0, vl);
    run1(vle(32, 4), result);
    setvl(8, 16, 0, vl);
    first = sent_log.size();
    run1(zvb_encode(2, 8, 4, 0), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last == first + 2, $sformatf(
          "vbrev.v v8, v4 at e16 after vle32.v v4 sends two reshuffles, sent %0d", last - first));
    check(find_reshuffle(first, last, 4, LAYOUT_E32, LAYOUT_E16) >= 0,
          "v4 is reshuffled from e32 to e16");
    check(find_reshuffle(first, last, 8, LAYOUT_E8, LAYOUT_E16) >= 0,
          "the partly written v8 is reshuffled from e8 to e16");
    check(sent_log[last].insn.op == INT_BREV && sent_log[last].insn.vs2.base == 4
          && sent_log[last].insn.vd.base == 8, "vbrev.v follows its reshuffles");

    // Reshuffle only the e8 source of vwsll.vv, whose destination is fully written
    setvl(32, 16, 0, vl);
    first = sent_log.size();
    run1(zvb_encode(13, 10, 4, 6), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last == first + 1
          && find_reshuffle(first, last, 6, LAYOUT_E8, LAYOUT_E16) == first,
          "vwsll.vv v10, v4, v6 at e16 reshuffles only v6");
    check(sent_log[last].insn.op == INT_WSLL && sent_log[last].insn.wide_dst
          && sent_log[last].insn.dst_layout == LAYOUT_E32,
          "vwsll.vv writes its destination in the e32 layout");

    // Read the widened pair at e32 without a reshuffle, then at e64 with one
    setvl(16, 32, 0, vl);
    first = sent_log.size();
    run1(zvb_encode(10, 12, 10, 11), result);
    check(result.status == RPT_DONE && sent_log.size() == first + 1,
          "vror.vv v12, v10, v11 at e32 reads the vwsll result in place");
    setvl(8, 64, 0, vl);
    first = sent_log.size();
    run1(zvb_encode(16, 12, 10, 11), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && last == first + 2
          && find_reshuffle(first, last, 10, LAYOUT_E32, LAYOUT_E64) == first
          && find_reshuffle(first, last, 11, LAYOUT_E32, LAYOUT_E64) == first + 1,
          "vclmul.vv v12, v10, v11 at e64 reshuffles v10 and v11 from e32");
    check(sent_log[last].insn.op == INT_CLMUL, "vclmul.vv follows its reshuffles");

    // Bring v0 to the mask layout for a masked vror.vx
    setvl(64, 8, 0, vl);
    first = sent_log.size();
    run1(zvb_encode(11, 12, 14, 3, 1'b0), result, 64'd3);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE && find_reshuffle(first, last, 0, LAYOUT_E8, LAYOUT_MASK) >= 0,
          "masked vror.vx reshuffles v0 to the mask layout");
    check(find_reshuffle(first, last, 12, LAYOUT_E64, LAYOUT_E8) >= 0,
          "masked vror.vx reshuffles its partly written e64 destination");

    // Copy vs2 when vwsll.vv reads it under a partly written destination
    setvl(5, 16, 0, vl);
    run1(vle(16, 9), result);
    first = sent_log.size();
    run1(zvb_encode(13, 8, 9, 2), result);
    last = sent_log.size() - 1;
    check(result.status == RPT_DONE, "vwsll.vv v8, v9, v2 at vl 5 completes");
    check(last > first && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 9 && sent_log[first].insn.vd.base == NUM_VREGS
          && sent_log[first].insn.dst_layout == LAYOUT_E16,
          "vwsll.vv copies v9 into the first scratch slot at e16");
    sent = sent_log[last].insn;
    check(sent.op == INT_WSLL && sent.vs2.base == NUM_VREGS && sent.vs1.base == 2
          && sent.vd.base == 8, "vwsll.vv reads vs2 from the copy and writes v8 in place");
    drain("after the Zvbb and Zvbc layout tags");
  endtask

  // Random encodings at and beside the new ones, checked against the reference model
  task automatic run_zvb_sweep();
`ifdef SPW_HAVE_REF
    report_t result;
    xlen_t vtype_value;
    xlen_t avl;
    logic [63:0] ref_vtype;
    int unsigned ref_vl;
    logic [63:0] old_vtype;
    int unsigned old_vl;
    logic [31:0] word;
    int unsigned vstart_value;
    bit ref_legal;
    int mismatch;
    int legal_count;
    int new_legal_count;
    int count;
    logic [5:0] funct6_choices[7] = '{
        6'b000001, 6'b010100, 6'b010101, 6'b110101, 6'b001100, 6'b001101, 6'b010010
    };
    $display("dispatch: Zvbb and Zvbc encoding sweep");
    mismatch = 0;
    legal_count = 0;
    new_legal_count = 0;
    csr_write(CSR_FRM, 0);
    run1(vsetvl(5'd1, 5'd2, 5'd3), result, 64'd0, 64'h8000_0000_0000_0000);
    ref_vtype = 64'h8000_0000_0000_0000;
    ref_vl = 0;
    for (int i = 0; i < ZvbSweepCount; i++) begin
      // Set vtype, often at e64 for the carry-less multiply
      vtype_value = pick_vtype();
      if ($urandom_range(3) == 0) begin
        vtype_value[5:3] = 3'b011;
      end
      avl = xlen_t'($urandom_range(600));
      old_vtype = ref_vtype;
      old_vl = ref_vl;
      run1(vsetvl(5'd1, 5'd2, 5'd3), result, avl, vtype_value);
      spw_ref_pkg::vsetvl_exec(vsetvl(5'd1, 5'd2, 5'd3), avl, vtype_value, old_vtype, old_vl,
                               ref_vtype, ref_vl);
      vstart_value = ($urandom_range(3) == 0) ? $urandom_range(1, 511) : 0;
      if (vstart_value != 0) begin
        csr_write(CSR_VSTART, xlen_t'(vstart_value));
      end

      // Pick a new form, or a neighbour with the same funct6 and any category
      if ($urandom_range(1) == 0) begin
        word = zvb_encode($urandom_range(ZvbFormCount - 1), pick_reg(), pick_reg(),
                          ($urandom_range(1) == 0) ? int'(pick_reg()) : $urandom_range(63),
                          1'($urandom_range(1)));
      end else begin
        word = opv(funct6_choices[$urandom_range(6)], 1'($urandom_range(1)), pick_reg(),
                   ($urandom_range(1) == 0) ? 5'($urandom_range(8, 15)) : pick_reg(),
                   3'($urandom_range(6)), pick_reg());
      end
      count = sent_log.size();
      run1(word, result, {$urandom(), $urandom()}, {$urandom(), $urandom()},
           {$urandom(), $urandom()});
      ref_legal = spw_ref_pkg::legal(word, ref_vtype, ref_vl, vstart_value, 3'd0);
      legal_count += int'(ref_legal);
      if (ref_legal && sent_log.size() > count && sent_log[sent_log.size()-1].insn.unit == UNIT_INT
          && sent_log[sent_log.size()-1].insn.op inside {[INT_ANDN : INT_WSLL], INT_CLMUL,
                                                          INT_CLMULH}) begin
        new_legal_count++;
      end
      if (probe_insn != word || probe_legal != ref_legal
          || (result.status == RPT_ILLEGAL) != !ref_legal) begin
        mismatch++;
        if (mismatch <= 20) begin
          $display("zvb sweep: %08h at vtype %h vl %0d vstart %0d: check %0d, report %0d, reference legal %0d",
                   word, ref_vtype, ref_vl, vstart_value, probe_legal, result.status, ref_legal);
        end
      end
      if (vstart_value != 0 && result.status == RPT_ILLEGAL) begin
        csr_write(CSR_VSTART, 0);
      end
      if (i % 5000 == 4999) begin
        $display("zvb sweep: %0d of %0d encodings", i + 1, ZvbSweepCount);
      end
    end
    $display("zvb sweep: %0d encodings, %0d legal by the reference, %0d of them Zvbb or Zvbc",
             ZvbSweepCount, legal_count, new_legal_count);
    check(new_legal_count > ZvbSweepCount / 20, $sformatf(
          "zvb sweep: enough legal Zvbb and Zvbc encodings, %0d", new_legal_count));
    check(mismatch == 0, $sformatf("zvb sweep: %0d verdict mismatches", mismatch));
    drain("after the Zvbb and Zvbc sweep");
`else
    check(0, "zvb sweep: reference model dv/ref/spw_ref_pkg.sv not found");
`endif
  endtask

  task automatic run_zvb();
    test_zvb_forms();
    test_zvb_reserved();
    test_zvb_vwsll();
    test_zvb_vl_vstart();
    test_zvb_layout();
    run_zvb_sweep();
  endtask

// Directed dispatch tests

  // Common encodings
  function automatic logic [31:0] vadd_vv(input int vd, input int vs2, input int vs1,
                                          input bit vm = 1);
    return opv(6'b000000, vm, 5'(vs2), 5'(vs1), IVV, 5'(vd));
  endfunction

  function automatic logic [31:0] vle(input int eew, input int vd, input bit vm = 1);
    logic [2:0] width;
    width = (eew == 8) ? 3'b000 : (eew == 16) ? 3'b101 : (eew == 32) ? 3'b110 : 3'b111;
    return vmem(1'b0, 3'd0, 1'b0, 2'b00, vm, 5'd0, 5'd10, width, 5'(vd));
  endfunction

  // Reset behaviour of the issue port, with an instruction waiting through reset
  task automatic test_reset();
    $display("dispatch: reset and the first cycle after it");
    rst_n = 1'b0;
    issue_queue.delete();
    clear_reports();
    issue(vsetivli(5'd1, 5'd7, 10'(vtypei(32, 0))));
    wait_cycles(3);
    check(!issue_ready && issue_valid, "issue_ready low in reset with an instruction waiting");
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    check(!issue_ready, "issue_ready low in the first cycle after reset");
    @(posedge clk);
    #0.1;
    check(issue_queue.size() == 1, "nothing accepted in the first cycle after reset");
    wait_reports(1, "vsetivli waiting through reset");
    check(reports.size() == 1 && reports[0].result == 7, "the waiting vsetivli runs after reset");
  endtask

  // Reset in the middle of traffic
  task automatic test_reset_traffic();
    report_t result;
    int vl;
    int first;
    $display("dispatch: reset in mid-traffic");
    setvl(16, 32, 0, vl);
    report_ready_pct = 50;
    insn_ready_pct = 50;
    max_delay = 10;
    for (int i = 0; i < 20; i++) begin
      issue(vadd_vv(2 * $urandom_range(15), 2 * $urandom_range(15), 2 * $urandom_range(15)));
      issue(vle(32, 8 * $urandom_range(3)));
    end
    wait_cycles(15);
    @(negedge clk);
    rst_n = 1'b0;
    issue_queue.delete();
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    clear_reports();
    report_ready_pct = 100;
    insn_ready_pct = 100;
    max_delay = 4;
    wait_cycles(10);
    check(reports.size() == 0, "no report of the old instructions after reset");
    check(dut.u_report_queue.alloc_ptr_q == 0 && dut.u_report_queue.free_ptr_q == 0,
          "window empty after reset");
    expect_verdict(vadd_vv(1, 2, 3), 0, "vadd after reset sees vill");
    setvl(16, 32, 0, vl);
    first = sent_log.size();
    run1(vadd_vv(4, 5, 6), result);
    check(result.status == RPT_DONE && sent_log.size() == first + 3,
          "tags are e8 again after reset");
    drain("after the reset in traffic");
  endtask

  // vsetvl* results
  task automatic test_vset();
    report_t result;
    xlen_t value;
    int vl;
    $display("dispatch: vsetvl, vsetvli, vsetivli");
    setvl(5, 32, 0, vl);
    check(vl == 5, $sformatf("vsetvli e32 m1 avl 5 gives 5, got %0d", vl));
    setvl(100, 32, 0, vl);
    check(vl == 16, $sformatf("vsetvli e32 m1 avl 100 gives 16, got %0d", vl));
    setvl(1000, 8, 3, vl);
    check(vl == 512, $sformatf("vsetvli e8 m8 avl 1000 gives 512, got %0d", vl));
    setvl(7, 32, 7, vl);
    check(vl == 7, $sformatf("vsetvli e32 mf2 avl 7 gives 7, got %0d", vl));
    setvl(9, 32, 7, vl);
    check(vl == 8, $sformatf("vsetvli e32 mf2 avl 9 gives 8, got %0d", vl));
    run1(vsetvli(5'd1, 5'd0, vtypei(16, 1)), result);
    check(result.result == 64, "rs1=x0, rd!=x0 gives VLMAX");
    run1(vsetvli(5'd0, 5'd0, vtypei(32, 2)), result);
    check(result.result == 64, "rs1=x0, rd=x0 keeps vl");
    run1(vsetivli(5'd1, 5'd31, 10'(vtypei(64, 0))), result);
    check(result.result == 8, "vsetivli uimm 31 at e64 m1 gives 8");
    run1(vsetvl(5'd1, 5'd2, 5'd3), result, 64'd3, {56'd0, 8'b1101_0011});
    check(result.status == RPT_DONE && result.result == 3, "vsetvl with ta, ma, e32 m8");

    // Unsupported vtype values
    run1(vsetvli(5'd1, 5'd2, {3'b000, 2'b00, 3'b100, 3'b000}), result, 64'd4);
    check(result.result == 0, "reserved vsew sets vill and vl 0");
    csr_read(CSR_VTYPE, value);
    check(value == 64'h8000_0000_0000_0000, "vtype reads vill alone");
    run1(vsetvli(5'd1, 5'd2, {3'b000, 2'b00, 3'b000, 3'b100}), result, 64'd4);
    check(result.result == 0, "reserved vlmul sets vill");
    run1(vsetvli(5'd1, 5'd2, {3'b000, 2'b00, 3'b001, 3'b101}), result, 64'd4);
    check(result.result == 0, "e16 at mf8 sets vill");
    run1(vsetvli(5'd1, 5'd2, {3'b001, 2'b00, 3'b000, 3'b000}), result, 64'd4);
    check(result.result == 0, "reserved vtype bit 8 sets vill");
    run1(vsetvl(5'd1, 5'd2, 5'd3), result, 64'd4, 64'h8000_0000_0000_0000);
    check(result.result == 0, "vsetvl with vill set in rs2 sets vill");
    expect_verdict(vadd_vv(1, 2, 3), 0, "vadd under vill");
    expect_verdict(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b000, 5'd8), 1,
                   "vl1re8 under vill");
    expect_verdict(opv(6'b100111, 1'b1, 5'd2, 5'd1, IVI, 5'd4), 1, "vmv2r under vill");
    expect_verdict({7'b1000010, 5'd3, 5'd2, 3'b111, 5'd1, OP_V}, 0, "reserved vsetvl form");
    setvl(16, 32, 0, vl);
    csr_read(CSR_VTYPE, value);
    check(value == 64'h10, $sformatf("vtype reads e32 m1, got %h", value));
  endtask

  // Plain issue, the report delay and the sequencer fields
  task automatic test_basic();
    report_t result;
    int vl;
    int index;
    $display("dispatch: vadd fields and report delay");
    setvl(10, 16, 0, vl);
    run1(vadd_vv(4, 8, 12), result);
    check(result.status == RPT_DONE && !result.result_valid, "vadd.vv done");
    run1(vadd_vv(4, 8, 12), result);
    check(report_cycle[0] - issue_cycle[issue_cycle.size() - 1] <= 3,
          $sformatf("vadd reported within 3 cycles of issue, took %0d",
                    report_cycle[0] - issue_cycle[issue_cycle.size() - 1]));
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0, "vadd reaches the sequencer");
    if (index >= 0) begin
      vinsn_t sent;
      sent = sent_log[index].insn;
      check(sent.vd.valid && sent.vd.base == 4 && sent.vs2.base == 8 && sent.vs1.base == 12
            && sent.vs1.valid && !sent.scalar_op, "vadd operands");
      check(sent.sew == EW16 && sent.vl == 10 && sent.evl == 10 && sent.vstart == 0
            && sent.vm, "vadd sew, vl, evl, vstart");
    end

    run1(opv(6'b000000, 1'b1, 5'd8, 5'b10000, IVI, 5'd4), result);
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0 && sent_log[index].insn.scalar == 64'hffff_ffff_ffff_fff0
          && sent_log[index].insn.scalar_op, "vadd.vi sign-extends simm5");
    run1(opv(6'b100101, 1'b1, 5'd8, 5'b10000, IVI, 5'd4), result);
    index = find_sent(UNIT_INT, INT_SLL);
    check(index >= 0 && sent_log[index].insn.scalar == 64'd16, "vsll.vi zero-extends uimm5");
    run1(opv(6'b110001, 1'b1, 5'd8, 5'd10, MVV, 5'd4), result);
    index = find_sent(UNIT_INT, INT_WADD);
    check(index >= 0 && sent_log[index].insn.wide_dst && sent_log[index].insn.vd.eew == EW32
          && sent_log[index].insn.vd.emul_log2 == 1, "vwadd.vv is widening");
    run1(opv(6'b010010, 1'b1, 5'd8, 5'b00111, MVV, 5'd4), result);
    index = find_sent(UNIT_INT, INT_SEXT);
    check(index >= 0 && sent_log[index].insn.ext_ratio == 1 && sent_log[index].insn.vs2.eew == EW8,
          "vsext.vf2 ratio and source width");
    run1(opv(6'b101100, 1'b1, 5'd8, 5'd1, FVF, 5'd4), result, '0, '0, 64'hffff_ffff_ffff_3c00);
    index = find_sent(UNIT_FMA, FMA_MACC);
    check(index >= 0 && sent_log[index].insn.vd_is_src && sent_log[index].insn.scalar == 64'h3c00,
          "vfmacc.vf accumulates and takes the boxed scalar");
  endtask

  // Decode items of the robustness list
  task automatic test_robustness();
    report_t result;
    xlen_t value;
    int vl;
    int index;
    $display("dispatch: reserved encodings, EEW and EMUL, overlaps, vl and vstart");
    setvl(16, 32, 0, vl);

    // Reserved encodings
    expect_verdict(opv(6'b010110, 1'b1, 5'd1, 5'd2, IVV, 5'd3), 0, "OPIVV funct6 010110");
    expect_verdict(opv(6'b000001, 1'b1, 5'd1, 5'd2, FVF, 5'd3), 0, "vfredusum.vf");
    expect_verdict(opv(6'b010000, 1'b1, 5'd1, 5'd2, IVV, 5'd3), 0, "vadc with vm=1");
    expect_verdict(opv(6'b010111, 1'b1, 5'd1, 5'd2, IVV, 5'd3), 0, "vmv.v.v with vs2 != 0");
    expect_verdict(opv(6'b011001, 1'b0, 5'd1, 5'd2, MVV, 5'd3), 0, "masked vmand");
    expect_verdict(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b010, 5'd8), 0,
                   "load width 010");
    expect_verdict(vmem(1'b0, 3'd0, 1'b1, 2'b00, 1'b1, 5'd0, 5'd10, 3'b000, 5'd8), 0, "mew=1");
    expect_verdict(vmem(1'b0, 3'd2, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b000, 5'd8), 0,
                   "whole-register load of 3 registers");
    expect_verdict(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b00001, 5'd10, 3'b000, 5'd8), 0,
                   "reserved lumop");
    expect_verdict(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'b10000, 5'd10, 3'b000, 5'd8), 0,
                   "fault-only-first store");
    expect_verdict(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b110, 5'd8), 0,
                   "whole-register store with EEW 32");
    expect_verdict(opv(6'b100111, 1'b1, 5'd2, 5'd2, IVI, 5'd4), 0, "vmv3r");
    expect_verdict(opv(6'b100111, 1'b1, 5'd3, 5'd1, IVI, 5'd4), 0, "vmv2r misaligned");

    // EEW and EMUL
    setvl(8, 64, 0, vl);
    expect_verdict(opv(6'b110000, 1'b1, 5'd2, 5'd4, MVV, 5'd8), 0, "vwaddu at SEW 64");
    expect_verdict(opv(6'b000000, 1'b1, 5'd2, 5'd4, FVV, 5'd8), 1, "vfadd at SEW 64");
    expect_verdict(opv(6'b110000, 1'b1, 5'd2, 5'd4, FVV, 5'd8), 0, "vfwadd at SEW 64");
    expect_verdict(vle(8, 8), 1, "vle8 at e64 m1, EMUL 1/8");
    setvl(8, 8, 3, vl);
    expect_verdict(vle(64, 8), 0, "vle64 at e8 m8, EMUL 64");
    expect_verdict(opv(6'b110000, 1'b1, 5'd8, 5'd16, MVV, 5'd0), 0, "vwaddu at m8");
    expect_verdict(opv(6'b000000, 1'b1, 5'd8, 5'd16, FVV, 5'd0), 0, "vfadd at SEW 8");
    setvl(8, 16, 0, vl);
    expect_verdict(opv(6'b110000, 1'b1, 5'd2, 5'd4, FVV, 5'd8), 1, "vfwadd from SEW 16");
    expect_verdict(opv(6'b010010, 1'b1, 5'd2, 5'b00100, MVV, 5'd8), 0, "vzext.vf4 at SEW 16");
    setvl(8, 16, 6, vl);
    expect_verdict(opv(6'b010010, 1'b1, 5'd2, 5'b00110, MVV, 5'd8), 1,
                   "vzext.vf2 at e16 mf4, source EMUL 1/8");

    // Alignment and overlaps at m1 and m2
    setvl(8, 16, 0, vl);
    expect_verdict(opv(6'b110000, 1'b1, 5'd9, 5'd10, MVV, 5'd8), 1,
                   "vwaddu.vv v8, v9, v10: overlap in the highest register");
    expect_verdict(opv(6'b110000, 1'b1, 5'd8, 5'd10, MVV, 5'd8), 0,
                   "vwaddu.vv v8, v8, v10: overlap in the lowest register");
    expect_verdict(opv(6'b110000, 1'b1, 5'd9, 5'd10, MVV, 5'd9), 0, "vwaddu to an odd group");
    expect_verdict(opv(6'b101100, 1'b1, 5'd0, 5'd3, IVI, 5'd0), 1, "vnsrl.wi v0, v0, 3");
    expect_verdict(opv(6'b101100, 1'b1, 5'd0, 5'd3, IVI, 5'd1), 0, "vnsrl.wi v1, v0, 3");
    expect_verdict(opv(6'b010010, 1'b1, 5'd8, 5'b00110, MVV, 5'd8), 0,
                   "vzext.vf2 at m1, source EMUL 1/2 overlapping");
    expect_verdict(vadd_vv(0, 2, 3, 0), 0, "masked vadd writing v0");
    expect_verdict(opv(6'b011000, 1'b0, 5'd2, 5'd3, IVV, 5'd0), 1, "masked vmseq writing v0");
    expect_verdict(opv(6'b010000, 1'b0, 5'd2, 5'd3, IVV, 5'd0), 0, "vadc writing v0");
    expect_verdict(opv(6'b001100, 1'b1, 5'd2, 5'd3, IVV, 5'd2), 0, "vrgather vd = vs2");
    setvl(8, 16, 1, vl);
    expect_verdict(vadd_vv(1, 2, 4), 0, "vadd to v1 at m2");
    expect_verdict(opv(6'b011000, 1'b1, 5'd8, 5'd10, IVV, 5'd9), 0,
                   "vmseq v9 inside the source group v8-v9");
    expect_verdict(opv(6'b011000, 1'b1, 5'd8, 5'd10, IVV, 5'd8), 1,
                   "vmseq v8 on the lowest source register");
    expect_verdict(vmem(1'b0, 3'd3, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b101, 5'd26), 0,
                   "segment load past v31");

    // vl=0 and vstart at or past vl
    run1(vsetivli(5'd1, 5'd0, 10'(vtypei(32, 0))), result);
    check(result.result == 0, "vsetivli avl 0");
    expect_verdict(vadd_vv(1, 2, 3), 1, "vadd at vl 0");
    setvl(8, 32, 0, vl);
    csr_write(CSR_VSTART, 20);
    run1(vadd_vv(4, 5, 6), result);
    index = find_sent(UNIT_INT, INT_ADD);
    check(result.status == RPT_DONE && index >= 0 && sent_log[index].insn.vstart == 20,
          "vadd with vstart 20 past vl 8 is sent with its vstart");
    check(result.vstart == 0, "vadd with vstart 20 reports vstart 0");
    run1(vadd_vv(4, 5, 6), result);
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0 && sent_log[index].insn.vstart == 0, "vstart is 0 after an instruction");

    // vstart must be zero for reductions
    csr_write(CSR_VSTART, 3);
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd4, MVV, 5'd2), result);
    check(result.status == RPT_ILLEGAL && !probe_legal, "vredsum with vstart 3 is illegal");
    check(result.vstart == 0, $sformatf(
          "illegal vredsum reports vstart 0, got %0d", result.vstart));
    csr_read(CSR_VSTART, value);
    check(value == 3, $sformatf("vstart keeps 3 after an illegal instruction, got %0d", value));
    csr_write(CSR_VSTART, 0);
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd4, MVV, 5'd2), result);
    check(result.status == RPT_DONE && probe_legal && probe_supported,
          "vredsum with vstart 0 is legal and executed");

    // NaN-boxing of .vf scalars
    setvl(8, 16, 0, vl);
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd1, FVF, 5'd4), result, '0, '0, 64'hffff_ffff_ffff_3c00);
    index = find_sent(UNIT_FPU, FPU_ADD);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h3c00, "boxed f16 scalar kept");
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd1, FVF, 5'd4), result, '0, '0, 64'h0000_0000_0000_3c00);
    index = find_sent(UNIT_FPU, FPU_ADD);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h7e00,
          "improperly boxed f16 scalar becomes the canonical NaN");
    setvl(8, 32, 0, vl);
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd1, FVF, 5'd4), result, '0, '0, 64'h7fff_ffff_3f80_0000);
    index = find_sent(UNIT_FPU, FPU_ADD);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h7fc0_0000,
          "improperly boxed f32 scalar becomes the canonical NaN");
    run1(opv(6'b010111, 1'b1, 5'd0, 5'd1, FVF, 5'd4), result, '0, '0, 64'hffff_ffff_3f80_0000);
    index = find_sent(UNIT_INT, INT_MV);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h3f80_0000
          && sent_log[index].insn.scalar_op, "vfmv.v.f goes to the integer unit as a move");
    run1(opv(6'b010111, 1'b0, 5'd2, 5'd1, FVF, 5'd4), result, '0, '0, 64'h0);
    index = find_sent(UNIT_INT, INT_MERGE);
    check(index >= 0 && sent_log[index].insn.scalar == 64'h7fc0_0000,
          "vfmerge.vfm unboxes its scalar");

    // Reserved rounding modes
    csr_write(CSR_FRM, 5);
    expect_verdict(opv(6'b000000, 1'b1, 5'd8, 5'd2, FVV, 5'd4), 0, "vfadd with frm 5");
    expect_verdict(opv(6'b000100, 1'b1, 5'd8, 5'd2, FVV, 5'd4), 1, "vfmin with frm 5");
    csr_write(CSR_FRM, 7);
    expect_verdict(opv(6'b100100, 1'b1, 5'd8, 5'd2, FVV, 5'd4), 0, "vfmul with frm 7");
    csr_write(CSR_FRM, 3);
    run1(opv(6'b100100, 1'b1, 5'd8, 5'd2, FVV, 5'd4), result);
    index = find_sent(UNIT_FMA, FMA_MUL);
    check(index >= 0 && sent_log[index].insn.frm == RM_RUP, "frm captured per instruction");
    csr_write(CSR_FRM, 0);
  endtask

  // Flags of an older instruction land before a clear
  task automatic test_dr05();
    int vl;
    $display("dispatch: DR-05 fflags clear after a late older completion");
    setvl(8, 32, 0, vl);
    clear_reports();
    next_complete_delay = 40;
    next_fflags = 5'b10000;
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, FVV, 5'd4));
    issue(csr(3'b101, CSR_FFLAGS, 5'd0, 5'd0));
    issue(csr(3'b010, CSR_FFLAGS, 5'd0, 5'd1));
    wait_reports(3, "vfadd, csrwi fflags, csrr fflags");
    if (reports.size() >= 3) begin
      check(reports[2].result == 0, $sformatf("fflags reads 0 after the clear, got %h",
                                              reports[2].result));
      check(report_cycle[1] >= issue_cycle[issue_cycle.size() - 3] + 40,
            "the clear waits for the older completion");
    end
    clear_reports();
    next_complete_delay = 30;
    next_fflags = 5'b01000;
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, FVV, 5'd4));
    issue(csr(3'b010, CSR_FFLAGS, 5'd0, 5'd1));
    wait_reports(2, "vfadd, csrr fflags");
    if (reports.size() >= 2) begin
      check(reports[1].result == 64'h08, $sformatf("fflags reads DZ, got %h", reports[1].result));
    end
    csr_write(CSR_FFLAGS, 0);
  endtask

  // Saturation of an older instruction lands before a vxsat or vcsr clear
  task automatic test_vxsat();
    int vl;
    int index;
    xlen_t value;
    $display("dispatch: vxsat accrual and clears after a late older completion");
    setvl(8, 32, 0, vl);
    csr_write(CSR_VCSR, 64'h4);
    clear_reports();
    next_complete_delay = 40;
    next_vxsat = 1'b1;
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, IVV, 5'd4));
    issue(csr(3'b101, CSR_VXSAT, 5'd0, 5'd0));
    issue(csr(3'b010, CSR_VCSR, 5'd0, 5'd1));
    wait_reports(3, "vadd, csrwi vxsat, csrr vcsr");
    if (reports.size() >= 3) begin
      check(reports[2].result == 64'h4, $sformatf("vcsr reads vxrm 2 and no vxsat, got %h",
                                                  reports[2].result));
      check(report_cycle[1] >= issue_cycle[issue_cycle.size() - 3] + 40,
            "the vxsat clear waits for the older completion");
    end

    // Read vxsat behind a late saturating completion, then clear it through vcsr
    clear_reports();
    next_complete_delay = 30;
    next_vxsat = 1'b1;
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, IVV, 5'd4));
    issue(csr(3'b010, CSR_VXSAT, 5'd0, 5'd1));
    wait_reports(2, "vadd, csrr vxsat");
    if (reports.size() >= 2) begin
      check(reports[1].result == 64'h1, $sformatf("vxsat reads 1, got %h", reports[1].result));
    end
    clear_reports();
    next_complete_delay = 30;
    next_vxsat = 1'b1;
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, IVV, 5'd4));
    issue(csr(3'b111, CSR_VCSR, 5'd1, 5'd1));
    wait_reports(2, "vadd, csrrci vcsr");
    if (reports.size() >= 2) begin
      check(reports[1].result == 64'h5, $sformatf("csrrci vcsr returns 5, got %h",
                                                  reports[1].result));
    end
    csr_read(CSR_VCSR, value);
    check(value == 64'h4, $sformatf("vcsr after csrrci keeps vxrm, got %h", value));

    // An instruction right behind a vxrm or vcsr write captures the new rounding mode
    clear_reports();
    issue(csr(3'b101, CSR_VXRM, 5'd3, 5'd0));
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, IVV, 5'd4));
    wait_reports(2, "csrwi vxrm, vadd");
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0 && sent_log[index].insn.vxrm == 2'd3, "vxrm write reaches the next vadd");
    clear_reports();
    issue(csr(3'b101, CSR_VCSR, 5'd2, 5'd0));
    issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, IVV, 5'd4));
    wait_reports(2, "csrwi vcsr, vadd");
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0 && sent_log[index].insn.vxrm == 2'd1, "vcsr write reaches the next vadd");
    csr_write(CSR_VCSR, 0);
  endtask

  // Flush beside a report and a CSR write behind a trap
  task automatic test_dr07();
    report_t result;
    xlen_t value;
    int vl;
    $display("dispatch: DR-07 flush beside a trap report, CSR write behind a trap");
    setvl(8, 32, 0, vl);

    // A flush in the handshake cycle leaves the old stream dropped
    flush_same_cycle = 1'b1;
    clear_reports();
    issue(opv(6'b010110, 1'b1, 5'd1, 5'd2, IVV, 5'd3));
    wait_reports(1, "illegal with a flush beside");
    flush_same_cycle = 1'b0;
    wait_cycles(3);
    issue(vadd_vv(4, 5, 6));
    wait_cycles(30);
    check(reports.size() == 1, "instruction after an ignored flush is dropped");
    check(dut.u_report_queue.drop_q, "still dropping until a later flush");
    pulse_flush();
    wait_cycles(2);
    run1(vadd_vv(4, 5, 6), result);
    check(result.status == RPT_DONE, "new stream runs after the flush");

    // A flush with no trap pending has no effect
    pulse_flush();
    run1(vadd_vv(4, 5, 6), result);
    check(result.status == RPT_DONE, "stray flush has no effect");

    // A CSR write behind a trap never takes effect
    csr_write(CSR_VXRM, 1);
    clear_reports();
    issue(opv(6'b010110, 1'b1, 5'd1, 5'd2, IVV, 5'd3));
    issue(csr(3'b101, CSR_VXRM, 5'd3, 5'd0));
    wait_reports(1, "illegal then csrwi vxrm");
    wait_cycles(20);
    check(reports.size() == 1, "the CSR write behind the trap gets no report");
    csr_read(CSR_VXRM, value);
    check(value == 1, $sformatf("vxrm keeps 1, got %0d", value));
    csr_write(CSR_VXRM, 2);
    csr_read(CSR_VXRM, value);
    check(value == 2, "vxrm takes a later write");
  endtask

  // Effective lengths and scalar moves at vl=0
  task automatic test_dr08();
    report_t result;
    int vl;
    int index;
    $display("dispatch: DR-08 vmv.x.s at vl 0 and vstart against evl");
    run1(vsetivli(5'd1, 5'd0, 10'(vtypei(32, 0))), result);
    run1(opv(6'b010000, 1'b1, 5'd3, 5'd0, MVV, 5'd1), result);
    index = find_sent(UNIT_XLANE, XLN_MV_X_S);
    check(index >= 0 && sent_log[index].insn.vl == 0, "vmv.x.s at vl 0 reaches the permute unit");
    check(result.status == RPT_DONE && result.result_valid
          && result.result == (64'hf00d_0000_0000_0000 | xlen_t'(sent_log[index].insn.iid)),
          "vmv.x.s reports the scalar result");
    run1(opv(6'b010000, 1'b1, 5'd3, 5'd0, FVV, 5'd1), result);
    index = find_sent(UNIT_XLANE, XLN_FMV_F_S);
    check(index >= 0 && result.status == RPT_DONE && result.result_valid
          && result.result == (64'hf00d_0000_0000_0000 | xlen_t'(sent_log[index].insn.iid)),
          "vfmv.f.s at vl 0 reports the scalar result");
    run1(opv(6'b010000, 1'b1, 5'd0, 5'd5, MVX, 5'd3), result, 64'h55);
    index = find_sent(UNIT_XLANE, XLN_MV_S_X);
    check(result.status == RPT_DONE && index >= 0 && sent_log[index].insn.scalar == 64'h55,
          "vmv.s.x at vl 0 is sent");

    run1(vsetivli(5'd1, 5'd4, 10'(vtypei(8, 0))), result);
    csr_write(CSR_VSTART, 300);
    run1(vmem(1'b0, 3'd7, 1'b0, 2'b00, 1'b1, 5'b01000, 5'd10, 3'b000, 5'd8), result);
    index = sent_log.size() - 1;
    check(result.status == RPT_DONE && sent_log[index].has_mem
          && sent_log[index].mem.mode == MEM_WHOLE && sent_log[index].mem.evl == 512
          && sent_log[index].mem.vstart == 300 && sent_log[index].mem.nf == 7,
          "vl8re8 with vstart 300 at vl 4 keeps evl 512");
    setvl(17, 16, 0, vl);
    run1(opv(6'b100111, 1'b1, 5'd2, 5'd1, IVI, 5'd4), result);
    index = find_sent(UNIT_XLANE, XLN_MV_NR);
    check(index >= 0 && sent_log[index].insn.evl == 64, "vmv2r.v at e16 has evl 64");
    run1(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, 5'd10, 3'b000, 5'd8), result);
    index = sent_log.size() - 1;
    check(sent_log[index].has_mem && sent_log[index].mem.mode == MEM_MASK
          && sent_log[index].mem.evl == 3, "vlm.v at vl 17 has evl 3");
    check(sent_log[index].mem.data_layout == LAYOUT_E8,
          "vlm.v with a 3-byte body loads in the e8 layout to keep its tail");

    // Whole lane bytes of body keep the mask layout
    setvl(32, 16, 0, vl);
    run1(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, 5'd10, 3'b000, 5'd8), result);
    index = sent_log.size() - 1;
    check(sent_log[index].has_mem && sent_log[index].mem.evl == 4
          && sent_log[index].mem.data_layout == LAYOUT_MASK, "vlm.v at vl 32 loads a mask");
    csr_write(CSR_VSTART, 1);
    run1(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, 5'd10, 3'b000, 5'd8), result);
    index = sent_log.size() - 1;
    check(sent_log[index].has_mem && sent_log[index].mem.vstart == 1
          && sent_log[index].mem.data_layout == LAYOUT_E8
          && sent_log[index - 1].insn.op == XLN_RESHUFFLE
          && sent_log[index - 1].insn.src_layout == LAYOUT_MASK
          && sent_log[index - 1].insn.dst_layout == LAYOUT_E8,
          "vlm.v resumed at byte 1 reshuffles v8 and loads in the e8 layout");

    // Mask accesses count their groups in bytes whatever SEW is
    setvl(64, 64, 3, vl);
    csr_write(CSR_VSTART, 5);
    run1(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, 5'd10, 3'b000, 5'd14), result);
    index = sent_log.size() - 1;
    check(sent_log[index].has_mem && sent_log[index].mem.mode == MEM_MASK
          && sent_log[index].mem.vstart == 5 && sent_log[index].mem.evl == 8
          && sent_log[index].insn.vd.eew == EW8, "vlm.v at e64 from byte 5 has EEW 8 in the sequencer");
    setvl(64, 64, 3, vl);
    csr_write(CSR_VSTART, 5);
    run1(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'b01011, 5'd10, 3'b000, 5'd14), result);
    index = sent_log.size() - 1;
    check(sent_log[index].has_mem && sent_log[index].mem.mode == MEM_MASK
          && sent_log[index].insn.vd.eew == EW8, "vsm.v at e64 has EEW 8 in the sequencer");
  endtask

  // Memory trap, discard of younger instructions and the vstart record
  task automatic test_mem_trap();
    report_t result;
    xlen_t value;
    int vl;
    int index;
    $display("dispatch: memory trap, discard and vstart");
    setvl(16, 32, 0, vl);
    clear_reports();
    discard_seen = '0;
    next_mem_fault = 1'b1;
    next_mem_report = '0;
    next_mem_report.trap = 1'b1;
    next_mem_report.cause = CAUSE_LOAD_PAGE_FAULT;
    next_mem_report.tval = 64'h1234;
    next_mem_report.vstart = 5;
    max_delay = 12;
    issue(vle(32, 4));
    issue(vadd_vv(8, 9, 10));
    issue(vadd_vv(11, 12, 13));
    wait_reports(1, "faulting vle32");
    wait_cycles(20);
    max_delay = 4;
    check(reports.size() == 1, "younger instructions get no report");
    check(reports[0].status == RPT_MEM_TRAP && reports[0].cause == CAUSE_LOAD_PAGE_FAULT
          && reports[0].tval == 64'h1234 && reports[0].vstart == 5, "trap report fields");
    check(discard_seen != '0, "discard pulsed for the younger instructions");
    csr_read(CSR_VSTART, value);
    check(value == 5, $sformatf("vstart holds the trap element, got %0d", value));
    run1(vadd_vv(8, 9, 10), result);
    index = find_sent(UNIT_INT, INT_ADD);
    check(index >= 0 && sent_log[index].insn.vstart == 5, "the resumed instruction starts at 5");
    csr_read(CSR_VSTART, value);
    check(value == 0, "vstart is 0 after the resumed instruction");

    // Trim hook
    next_mem_fault = 1'b1;
    next_mem_report = '0;
    next_mem_report.trim = 1'b1;
    next_mem_report.new_vl = 3;
    run1(vle(32, 4), result);
    check(result.status == RPT_DONE, "trimmed load is done");
    csr_read(CSR_VL, value);
    check(value == 3, $sformatf("vl trimmed to 3, got %0d", value));
  endtask

  // Window limit, in-order reports and permission
  task automatic test_window();
    report_t result;
    int vl;
    int accepted;
    bit in_order;
    $display("dispatch: 32 iids in flight, in-order reports, permission");
    setvl(16, 32, 0, vl);
    run1(vadd_vv(8, 9, 10), result);
    drain("before the window test");

    // Only the oldest unreported instruction holds permission
    clear_reports();
    report_ready_pct = 0;
    for (int i = 0; i < 5; i++) begin
      issue(vadd_vv(8, 9, 10));
    end
    wait_cycles(20);
    check($countones(permit) == 1 && permit[dut.u_report_queue.report_ptr_q[4:0]],
          $sformatf("permission for the oldest unreported only, got %b", permit));
    report_ready_pct = 100;
    wait_reports(5, "held reports");
    drain("after the permission check");
    clear_reports();
    hold_complete = 1'b1;
    for (int i = 0; i < 40; i++) begin
      issue(vadd_vv(8, 9, 10));
    end
    wait_cycles(200);
    accepted = 40 - issue_queue.size();
    check(reports.size() == 32, $sformatf("32 reports with completions held, got %0d",
                                          reports.size()));
    check(accepted <= 32 + 1 + IssueDepth, $sformatf(
          "issue stops at 32 in flight plus the tag stage and the issue FIFO, accepted %0d",
          accepted));
    check(!issue_ready, "issue_ready low with 32 iids in flight");
    check(permit == '1, "every reported instruction holds permission");
    hold_complete = 1'b0;
    wait_reports(40, "window drains");
    in_order = 1;
    for (int i = 1; i < reports.size(); i++) begin
      if (reports[i].tag != reports[i - 1].tag + 1'b1) begin
        in_order = 0;
      end
    end
    check(in_order, "reports leave in program order");
    drain("after the window test");
  endtask

  // Layout tags and inserted reshuffles
  task automatic test_reshuffle();
    report_t result;
    int vl;
    int first;
    $display("dispatch: layout tags and reshuffles");
    reset_dut();
    wait_cycles(2);
    setvl(64, 32, 0, vl);
    first = sent_log.size();
    run1(vadd_vv(4, 1, 2), result);
    check(sent_log.size() == first + 3, "two reshuffles before vadd at e32");
    if (sent_log.size() == first + 3) begin
      check(sent_log[first].insn.op == XLN_RESHUFFLE && sent_log[first].insn.vd.base == 1
            && sent_log[first].insn.src_layout == LAYOUT_E8
            && sent_log[first].insn.dst_layout == LAYOUT_E32, "reshuffle of v1 from e8 to e32");
      check(sent_log[first + 1].insn.op == XLN_RESHUFFLE && sent_log[first + 1].insn.vd.base == 2,
            "reshuffle of v2");
      check(sent_log[first + 1].insn.iid == sent_log[first].insn.iid + 1'b1
            && sent_log[first + 2].insn.iid == sent_log[first].insn.iid + 2'd2,
            "reshuffles take iids in program order");
    end
    first = sent_log.size();
    run1(vadd_vv(4, 4, 1), result);
    check(sent_log.size() == first + 1, "no reshuffle once tags match");

    // Partial write of a register with another tag
    setvl(5, 16, 0, vl);
    first = sent_log.size();
    run1(vadd_vv(5, 6, 6), result);
    check(sent_log.size() == first + 3 && sent_log[first].insn.vd.base == 5
          && sent_log[first + 1].insn.vd.base == 6, "partly written v5 and read v6 reshuffled");

    // Mask destination and v0 as mask
    first = sent_log.size();
    run1(opv(6'b011000, 1'b1, 5'd1, 5'd2, IVV, 5'd0), result);
    check(sent_log.size() == first + 4 && sent_log[first].insn.vd.base == 0
          && sent_log[first].insn.dst_layout == LAYOUT_MASK,
          "vmseq reshuffles v0 to mask and its sources to e16");
    first = sent_log.size();
    run1(vadd_vv(3, 1, 2, 0), result);
    check(sent_log.size() == first + 2 && sent_log[first].insn.vd.base == 3,
          "masked vadd reshuffles only its partly written destination");

    // Loads always reshuffle a differently tagged destination
    setvl(16, 32, 0, vl);
    first = sent_log.size();
    run1(vle(32, 1), result);
    check(sent_log.size() == first + 2 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vd.base == 1, "vle32 reshuffles its e16 destination");
    check(sent_log[sent_log.size() - 1].mem.data_layout == LAYOUT_E32, "load data layout");

    // Stores convert on the fly from the tag
    first = sent_log.size();
    run1(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b000, 5'd1), result);
    check(sent_log.size() == first + 1 && sent_log[first].mem.data_layout == LAYOUT_E32,
          "vse8 of an e32 register needs no reshuffle");

    // Whole-register moves copy the tag
    first = sent_log.size();
    run1(opv(6'b100111, 1'b1, 5'd0, 5'd0, IVI, 5'd9), result);
    check(sent_log.size() == first + 1 && sent_log[first].insn.dst_layout == LAYOUT_MASK,
          "vmv1r copies the mask tag of v0");

    // Scalar move into a copied e16 group, then read back at e64
    setvl(32, 16, 1, vl);
    run1(vadd_vv(28, 2, 4), result);
    run1(vadd_vv(30, 2, 4), result);
    first = sent_log.size();
    run1(opv(6'b100111, 1'b1, 5'd28, 5'd3, IVI, 5'd8), result);
    check(sent_log.size() == first + 1 && sent_log[first].insn.op == XLN_MV_NR
          && sent_log[first].insn.dst_layout == LAYOUT_E16, "vmv4r.v v8, v28 copies the e16 tag");
    setvl(100, 64, 0, vl);
    first = sent_log.size();
    run1(opv(6'b010000, 1'b1, 5'd0, 5'd11, MVX, 5'd9), result, 64'h0000_0000_8000_2000);
    check(sent_log.size() == first + 2 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vd.base == 9 && sent_log[first].insn.src_layout == LAYOUT_E16
          && sent_log[first].insn.dst_layout == LAYOUT_E64,
          "vmv.s.x at e64 reshuffles v9 from e16 first");
    if (sent_log.size() == first + 2) begin
      check(sent_log[first + 1].insn.op == XLN_MV_S_X && sent_log[first + 1].insn.vd.base == 9
            && sent_log[first + 1].insn.sew == EW64
            && sent_log[first + 1].insn.scalar == 64'h0000_0000_8000_2000
            && sent_log[first + 1].insn.dst_layout == LAYOUT_E64,
            "vmv.s.x carries the full 64-bit scalar at e64");
    end
    first = sent_log.size();
    run1(opv(6'b010000, 1'b1, 5'd9, 5'd0, MVV, 5'd14), result);
    check(sent_log.size() == first + 1 && sent_log[first].insn.op == XLN_MV_X_S
          && sent_log[first].insn.src_layout == LAYOUT_E64 && sent_log[first].insn.sew == EW64,
          "vmv.x.s reads v9 from its e64 layout");

    // Partly written destination over a narrower source: copy vs2 first
    setvl(5, 16, 0, vl);
    first = sent_log.size();
    run1(opv(6'b110001, 1'b1, 5'd9, 5'd10, MVV, 5'd8), result);
    check(result.status == RPT_DONE, "vwadd.vv v8, v9, v10 at vl < VLMAX completes");
    check(sent_log.size() > first + 1 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 9 && sent_log[first].insn.vd.base == NUM_VREGS
          && sent_log[first].insn.dst_layout == LAYOUT_E16,
          "vwadd.vv copies v9 into the first scratch register at e16");
    if (sent_log.size() > first + 1) begin
      check(sent_log[sent_log.size() - 1].insn.vs2.base == NUM_VREGS
            && sent_log[sent_log.size() - 1].insn.vs1.base == 10
            && sent_log[sent_log.size() - 1].insn.vd.base == 8,
            "vwadd.vv reads vs2 from the copy and writes v8 in place");
      check(sent_log[sent_log.size() - 2].insn.op == XLN_RESHUFFLE
            && sent_log[sent_log.size() - 2].insn.vd.base == sent_log[sent_log.size() - 2].insn.vs2.base,
            "in-place reshuffles follow the copy");
    end

    // Narrow source in the highest accumulator register: copy vs1
    first = sent_log.size();
    run1(opv(6'b111100, 1'b1, 5'd16, 5'd15, FVV, 5'd14), result);
    check(result.status == RPT_DONE, "vfwmacc.vv v14, v15, v16 at e16 completes");
    check(sent_log.size() > first + 1 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 15
          && sent_log[first].insn.vd.base == NUM_VREGS + SCRATCH_SLOT_REGS
          && sent_log[first].insn.dst_layout == LAYOUT_E16,
          "vfwmacc.vv copies v15 into the second scratch slot");
    check(sent_log[sent_log.size() - 1].insn.vs1.base == NUM_VREGS + SCRATCH_SLOT_REGS
          && sent_log[sent_log.size() - 1].insn.vs2.base == 16
          && sent_log[sent_log.size() - 1].insn.vd.base == 14,
          "vfwmacc.vv reads vs1 from the copy");

    // v0 as data and as the mask: copy the data operand, v0 itself takes the mask layout
    setvl(64, 8, 0, vl);
    run1(vadd_vv(0, 1, 2), result);
    first = sent_log.size();
    run1(opv(6'b010111, 1'b0, 5'd20, 5'd0, IVV, 5'd16), result);
    check(result.status == RPT_DONE, "vmerge.vvm v16, v20, v0, v0 completes");
    check(sent_log.size() > first + 1 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vs2.base == 0
          && sent_log[first].insn.vd.base == NUM_VREGS + SCRATCH_SLOT_REGS
          && sent_log[first].insn.dst_layout == LAYOUT_E8,
          "vmerge.vvm copies v0 at e8");
    check(sent_log[sent_log.size() - 1].insn.vs1.base == NUM_VREGS + SCRATCH_SLOT_REGS
          && sent_log[sent_log.size() - 1].insn.vs2.base == 20,
          "vmerge.vvm reads vs1 from the copy");
    begin
      bit mask_reshuffle;
      mask_reshuffle = 1'b0;
      for (int i = first + 1; i < sent_log.size() - 1; i++) begin
        if (sent_log[i].insn.vd.base == 0 && sent_log[i].insn.dst_layout == LAYOUT_MASK) begin
          mask_reshuffle = 1'b1;
        end
      end
      check(mask_reshuffle, "v0 is reshuffled to the mask layout after its copy");
    end

    // Both sources clash at LMUL 8: sixteen copies, one per register
    setvl(512, 8, 3, vl);
    first = sent_log.size();
    run1(opv(6'b011000, 1'b0, 5'd8, 5'd0, IVV, 5'd8), result);
    check(result.status == RPT_DONE, "vmseq.vv v8, v8, v0, v0.t at m8 completes");
    check(sent_log.size() > first + 16, "vmseq.vv v8, v8, v0, v0.t sends sixteen copies");
    if (sent_log.size() > first + 16) begin
      bit in_order;
      in_order = 1'b1;
      for (int k = 0; k < 16; k++) begin
        if (!(sent_log[first + k].insn.op == XLN_RESHUFFLE
              && int'(sent_log[first + k].insn.vs2.base) == ((k < 8) ? 8 + k : k - 8)
              && int'(sent_log[first + k].insn.vd.base) == NUM_VREGS + k)) begin
          in_order = 1'b0;
        end
      end
      check(in_order, "copies run v8 to v15 into slot 0, then v0 to v7 into slot 1");
      check(sent_log[sent_log.size() - 1].insn.vs2.base == NUM_VREGS
            && sent_log[sent_log.size() - 1].insn.vs1.base == NUM_VREGS + SCRATCH_SLOT_REGS
            && sent_log[sent_log.size() - 1].insn.vd.base == 8,
            "vmseq.vv reads both sources from scratch");
    end

    // Identical sources share one copy
    first = sent_log.size();
    run1(opv(6'b000000, 1'b0, 5'd0, 5'd0, IVV, 5'd16), result);
    check(result.status == RPT_DONE, "vadd.vv v16, v0, v0, v0.t at m8 completes");
    begin
      int copies;
      copies = 0;
      for (int i = first; i < sent_log.size(); i++) begin
        if (sent_log[i].insn.op == XLN_RESHUFFLE && sent_log[i].insn.vd.base >= NUM_VREGS) begin
          copies++;
        end
      end
      check(copies == 8, "vadd.vv v16, v0, v0, v0.t copies v0 to v7 once");
    end
    check(sent_log[sent_log.size() - 1].insn.vs2.base == NUM_VREGS
          && sent_log[sent_log.size() - 1].insn.vs1.base == NUM_VREGS,
          "both sources of vadd.vv read the shared copy");

    // Copies are internal entries and never reach the core
    check(reports.size() == 1, "one report for an instruction with copies");

    // A discard restores the speculative tags
    setvl(16, 32, 0, vl);
    drain("before the tag restore");
    clear_reports();
    next_mem_fault = 1'b1;
    next_mem_report = '0;
    next_mem_report.trap = 1'b1;
    next_mem_report.cause = CAUSE_LOAD_ACCESS;
    max_delay = 12;
    issue(vle(32, 20));
    issue(vadd_vv(24, 22, 22));
    wait_reports(1, "faulting load before vadd");
    wait_cycles(20);
    max_delay = 4;
    first = sent_log.size();
    run1(vadd_vv(24, 22, 22), result);
    check(sent_log.size() == first + 2 && sent_log[first].insn.op == XLN_RESHUFFLE
          && sent_log[first].insn.vd.base == 22, "reshuffle of v22 sent again after a discard");
    drain("after the tag tests");
  endtask

  // A reshuffle that has permission commits its tag, so a later discard keeps it
  task automatic test_reshuffle_commit();
    report_t result;
    int vl;
    int first;
    $display("dispatch: committed reshuffle tags across a discard");
    reset_dut();
    wait_cycles(2);
    setvl(16, 32, 0, vl);
    first = sent_log.size();
    run1(vadd_vv(26, 25, 25), result);
    check(sent_log.size() == first + 2 && sent_log[first].insn.unit == UNIT_XLANE
          && sent_log[first].insn.op == XLN_RESHUFFLE && sent_log[first].insn.vd.base == 25,
          "vadd at e32 reshuffles v25");
    drain("before the discard");

    // Discard behind a faulting load
    clear_reports();
    next_mem_fault = 1'b1;
    next_mem_report = '0;
    next_mem_report.trap = 1'b1;
    next_mem_report.cause = CAUSE_LOAD_ACCESS;
    max_delay = 12;
    issue(vle(32, 20));
    issue(vadd_vv(24, 22, 22));
    wait_reports(1, "faulting load before vadd");
    wait_cycles(20);
    max_delay = 4;

    first = sent_log.size();
    run1(vadd_vv(26, 25, 25), result);
    check(sent_log.size() == first + 1 && sent_log[first].insn.unit != UNIT_XLANE,
          "committed e32 tag of v25 kept after a discard");
    drain("after the committed tag test");
  endtask

  // Forwarded CSRs
  task automatic test_csr();
    report_t result;
    xlen_t value;
    int vl;
    $display("dispatch: forwarded CSRs");
    setvl(12, 16, 1, vl);
    csr_read(CSR_VLENB, value);
    check(value == 64, "vlenb is 64");
    csr_read(CSR_VL, value);
    check(value == 12, "vl reads 12");
    csr_read(CSR_VTYPE, value);
    check(value == 64'h09, "vtype reads e16 m2");
    expect_verdict(csr(3'b001, CSR_VL, 5'd1, 5'd0), 0, "write to vl");
    expect_verdict(csr(3'b001, CSR_VTYPE, 5'd1, 5'd0), 0, "write to vtype");
    expect_verdict(csr(3'b110, CSR_VLENB, 5'd1, 5'd0), 0, "csrrsi to vlenb");
    expect_verdict(csr(3'b001, CSR_ERRADDR, 5'd1, 5'd0), 0, "write to spwerraddr");
    expect_verdict(csr(3'b010, 12'h7c2, 5'd0, 5'd1), 0, "unknown CSR");
    expect_verdict(csr(3'b000, 12'h000, 5'd0, 5'd0), 0, "ecall");
    expect_verdict(csr(3'b010, CSR_VL, 5'd0, 5'd1), 1, "csrrs vl with x0 reads");

    // Error record
    err_record = '0;
    err_record.valid = 1'b1;
    err_record.is_write = 1'b1;
    err_record.resp = 2'b11;
    err_record.tag = 8'h5a;
    err_record.addr = 56'h12_3456_7890;
    csr_read(CSR_ERRADDR, value);
    check(value == 64'h12_3456_7890, "spwerraddr");
    csr_read(CSR_ERRINFO, value);
    check(value == 64'h5a1d, $sformatf("spwerrinfo fields, got %h", value));
    err_clear_count = 0;
    run1(csr(3'b101, CSR_ERRINFO, 5'd1, 5'd0), result);
    wait_cycles(2);
    check(err_clear_count == 1, "writing 1 to spwerrinfo bit 0 pulses err_clear_o once");
    err_record = '0;

    // vstart keeps only the bits of the largest element index
    csr_write(CSR_VSTART, 64'h3ff);
    csr_read(CSR_VSTART, value);
    check(value == 64'h1ff, $sformatf("vstart keeps 9 bits, got %h", value));
    csr_write(CSR_VSTART, 0);

    // Read-modify-write of the split CSRs
    csr_write(CSR_FCSR, 64'hff);
    csr_read(CSR_FRM, value);
    check(value == 7, "fcsr write sets frm");
    csr_read(CSR_FFLAGS, value);
    check(value == 5'h1f, "fcsr write sets fflags");
    run1(csr(3'b111, CSR_FFLAGS, 5'b00101, 5'd1), result);
    check(result.result == 5'h1f, "csrrci returns the old value");
    csr_read(CSR_FCSR, value);
    check(value == 64'hfa, $sformatf("fcsr after csrrci, got %h", value));
    csr_write(CSR_FCSR, 0);
    csr_write(CSR_VCSR, 64'h7);
    csr_read(CSR_VXRM, value);
    check(value == 3, "vcsr write sets vxrm");
    csr_read(CSR_VXSAT, value);
    check(value == 1, "vcsr write sets vxsat");
    run1(csr(3'b011, CSR_VXSAT, 5'd1, 5'd1), result, 64'h1);
    csr_read(CSR_VCSR, value);
    check(value == 6, $sformatf("vcsr after clearing vxsat, got %h", value));

    // fflags accrue from completions
    csr_write(CSR_FFLAGS, 0);
    next_fflags = 5'b00001;
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd2, FVV, 5'd4), result);
    csr_read(CSR_FFLAGS, value);
    check(value == 1, "fflags accrue NX from a completion");
    csr_write(CSR_FFLAGS, 0);
  endtask

  // Random traffic with backpressure everywhere
  task automatic test_traffic();
    int vl;
    int count;
    bit in_order;
    $display("dispatch: pipelined traffic with backpressure");
    setvl(30, 16, 1, vl);
    drain("before traffic");
    clear_reports();
    report_ready_pct = 60;
    insn_ready_pct = 70;
    mem_ready_pct = 70;
    max_delay = 10;
    count = 300;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(5))
        0: issue(vadd_vv(2 * $urandom_range(15), 2 * $urandom_range(15), 2 * $urandom_range(15)));
        1: issue(vle(8 << $urandom_range(3), 8 * $urandom_range(3)));
        2: issue(opv(6'b011000, 1'b1, 5'd2, 5'd4, IVV, 5'(2 * $urandom_range(15))));
        3: issue(opv(6'b010000, 1'b1, 5'd2, 5'd0, MVV, 5'd1));
        4: issue(opv(6'b101100, 1'b1, 5'd4, 5'd6, FVV, 5'd8));
        default: issue(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b110, 5'd12));
      endcase
    end
    wait_reports(count, "pipelined traffic");
    in_order = 1;
    for (int i = 1; i < reports.size(); i++) begin
      if (reports[i].tag != reports[i - 1].tag + 1'b1 || reports[i].status != RPT_DONE) begin
        in_order = 0;
      end
    end
    check(in_order, "every report done and in program order under backpressure");
    report_ready_pct = 100;
    insn_ready_pct = 100;
    mem_ready_pct = 100;
    max_delay = 4;
    drain("after traffic");
  endtask

  // Issue FIFO at full rate, then filled and emptied at random with valid held through ready
  task automatic test_issue_fifo();
    int vl;
    int first_issue;
    int first_sent;
    int count;
    bit consecutive;
    bit in_order;
    $display("dispatch: issue FIFO rate, fill and drain");
    setvl(16, 32, 0, vl);
    clear_reports();
    issue(vadd_vv(8, 9, 10));
    issue(vle(32, 16));
    wait_reports(2, "tags set before the issue FIFO test");
    drain("before the issue FIFO test");

    // Accept and send one instruction per cycle when nothing stalls
    clear_reports();
    first_issue = issue_cycle.size();
    first_sent = sent_log.size();
    count = 24;
    for (int i = 0; i < count; i++) begin
      issue((i % 3 == 2) ? vle(32, 16) : vadd_vv(8, 9, 10));
    end
    wait_reports(count, "full-rate issue");
    consecutive = (issue_cycle.size() == first_issue + count)
        && (sent_log.size() == first_sent + count);
    for (int i = 1; i < count && consecutive; i++) begin
      if (issue_cycle[first_issue+i] != issue_cycle[first_issue+i-1] + 1
          || sent_log[first_sent+i].when != sent_log[first_sent+i-1].when + 1) begin
        consecutive = 0;
      end
    end
    check(consecutive, "one instruction accepted and sent per cycle without stalls");
    check(sent_log.size() > first_sent
          && sent_log[first_sent].when - issue_cycle[first_issue] == 3,
          "an instruction reaches the sequencer three cycles after its issue handshake");
    drain("after full-rate issue");

    // Stall decode and the core at random
    clear_reports();
    fifo_monitor_clear();
    held_mem = 0;
    held_stores = 0;
    check_held = 1'b1;
    count = 0;
    for (int round = 0; round < 40; round++) begin
      int burst;
      report_ready_pct = 30 + $urandom_range(70);
      insn_ready_pct = 20 + $urandom_range(80);
      mem_ready_pct = 20 + $urandom_range(80);
      max_delay = 2 + $urandom_range(20);
      hold_complete = ($urandom_range(3) == 0);
      burst = 10 + $urandom_range(40);
      for (int i = 0; i < burst; i++) begin
        unique case ($urandom_range(9))
          0, 1, 2: issue(vadd_vv(2 * $urandom_range(15), 2 * $urandom_range(15),
                                 2 * $urandom_range(15)));
          3, 4: issue(vle(32, 8 * $urandom_range(3)));
          5, 6: issue(vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b110,
                           5'(8 * $urandom_range(3))));
          7: issue(csr(3'b010, CSR_FFLAGS, 5'd0, 5'd1));
          8: issue(csr(3'b101, CSR_VXRM, 5'($urandom_range(3)), 5'd0));
          default: issue(opv(6'b000000, 1'b1, 5'd8, 5'd2, FVV, 5'd4));
        endcase
      end
      count += burst;
      wait_cycles($urandom_range(40));
      hold_complete = 1'b0;

      // Let the FIFO run empty now and then
      if ($urandom_range(2) == 0) begin
        hold_issue = 1'b1;
        wait_cycles(10 + $urandom_range(30));
        hold_issue = 1'b0;
      end
    end
    hold_complete = 1'b0;
    report_ready_pct = 100;
    insn_ready_pct = 100;
    mem_ready_pct = 100;
    max_delay = 4;
    wait_reports(count, "random issue FIFO traffic");
    check_held = 1'b0;
    in_order = (reports.size() == count);
    for (int i = 1; i < reports.size(); i++) begin
      if (reports[i].tag != reports[i-1].tag + 1'b1 || reports[i].status != RPT_DONE) begin
        in_order = 0;
      end
    end
    check(in_order, $sformatf(
          "%0d instructions through the issue FIFO, each reported once, done and in order",
          count));
    check(fifo_monitor_errors == 0, $sformatf(
          "register stage kept its order and the held store count matched, %0d errors",
          fifo_monitor_errors));
    check(fifo_monitor_sends > count / 2, $sformatf(
          "register stage sent %0d of %0d", fifo_monitor_sends, count));
    $display("dispatch: issue FIFO full in %0d cycles, empty in %0d, ready fell %0d times with valid high",
             fifo_full_cycles, fifo_empty_cycles, ready_falls);
    check(fifo_full_cycles > 0 && fifo_empty_cycles > 0 && ready_falls > 10,
          "the issue FIFO was filled and emptied with valid held across falls of ready");
    drain("after random issue FIFO traffic");

    // Trap with the whole pipeline full, behind a full window and then behind a stalled sequencer
    for (int variant = 0; variant < 2; variant++) begin
      int first_sent;
      if (variant == 0) begin
        $display("dispatch: trap with the issue FIFO full behind a full window, drop and flush");
      end else begin
        $display("dispatch: trap with the issue FIFO full behind a stalled sequencer");
      end
      clear_reports();
      report_ready_pct = 0;
      hold_complete = 1'b1;
      flush_delay = 30;
      next_mem_fault = 1'b1;
      next_mem_report = '0;
      next_mem_report.trap = 1'b1;
      next_mem_report.cause = CAUSE_LOAD_PAGE_FAULT;
      next_mem_report.vstart = 0;
      first_sent = sent_log.size();
      issue(vle(32, 4));
      if (variant == 1) begin
        for (int waited = 0; waited < Timeout && sent_log.size() == first_sent; waited++) begin
          @(posedge clk);
        end
        insn_ready_pct = 0;
      end
      for (int i = 0; i < (variant == 0 ? 44 : 12); i++) begin
        issue((i % 2 == 0) ? vadd_vv(8, 9, 10) :
                             vmem(1'b1, 3'd0, 1'b0, 2'b00, 1'b1, 5'd0, 5'd10, 3'b110, 5'd12));
      end
      for (int waited = 0; waited < Timeout && dut.issue_fill != IssueDepth; waited++) begin
        @(posedge clk);
      end
      wait_cycles(2);
      check(dut.issue_fill == IssueDepth && !issue_ready && issue_valid,
            "issue FIFO full and ready low");
      check(variant == 0 || dut.send_count == spw_dispatch_pkg::SEND_DEPTH, "register stage full");
      check(stores_in_dispatch != 0 && mem_in_dispatch, "stores held in dispatch are counted");
      report_ready_pct = 100;
      wait_reports(1, "trap with the issue FIFO full");
      wait_cycles(20);
      check(reports.size() == 1 && reports[0].status == RPT_MEM_TRAP,
            "only the trap is reported from the full pipeline");
      check(issue_queue.size() == 0, "instructions behind the trap are accepted and dropped");
      check(dut.issue_fill == 0 && issue_ready && stores_in_dispatch == 0 && !mem_in_dispatch
            && !insn_valid && !mem_valid, "dispatch holds nothing while the old stream drops");
      insn_ready_pct = 100;
      hold_complete = 1'b0;
      wait_cycles(20);
      flush_delay = 1;
      clear_reports();
      first_sent = sent_log.size();
      for (int i = 0; i < 12; i++) begin
        issue((i % 3 == 0) ? vle(32, 16) : vadd_vv(8, 9, 10));
      end
      wait_reports(12, "new stream after the flush");
      in_order = (reports.size() == 12) && (sent_log.size() == first_sent + 12);
      for (int i = 0; i < reports.size(); i++) begin
        if (reports[i].status != RPT_DONE
            || (i > 0 && reports[i].tag != reports[i-1].tag + 1'b1)) begin
          in_order = 0;
        end
      end
      check(in_order, "the new stream after the flush is sent once and reported in order");
      drain("after the trap with the issue FIFO full");
    end
  endtask

  task automatic run_directed();
    test_reset();
    test_reset_traffic();
    test_vset();
    test_basic();
    test_robustness();
    test_dr05();
    test_vxsat();
    test_dr07();
    test_dr08();
    test_mem_trap();
    test_window();
    test_reshuffle();
    test_csr();
    test_traffic();
    test_issue_fifo();
  endtask

  // Compare the decode verdict of every conversion with the model under each rounding mode
  task automatic test_conversion_frm();
    report_t result;
    int vl;
    logic [31:0] word;
    logic [63:0] vtype_value;
    bit ref_legal;
    $display("dispatch: conversion verdicts under reserved rounding modes");
    for (int sew = 16; sew <= 32; sew *= 2) begin
      setvl(4, sew, 0, vl);
      vtype_value = (sew == 16) ? 64'h08 : 64'h10;
      for (int frm_value = 0; frm_value < 8; frm_value++) begin
        csr_write(CSR_FRM, xlen_t'(frm_value));
        for (int code = 0; code < 32; code++) begin
          word = opv(6'b010010, 1'b1, 5'd16, 5'(code), FVV, 5'd8);
          run1(word, result);
          ref_legal = expected_legal(word, vtype_value, vl, 0, 3'(frm_value));
          check(probe_insn == word && probe_legal == ref_legal, $sformatf(
                "conversion %08h at e%0d frm %0d: check says %0d, reference %0d", word, sew,
                frm_value, probe_legal, ref_legal));
        end
      end
    end
    csr_write(CSR_FRM, 0);
  endtask

  // Fault-only-first loads are still reported unsupported by decode, so the hold test forces the
  // support verdict on to reach the dispatch logic behind it.
  task automatic force_supported(input bit on);
    if (on) force dut.u_decode_stage.shape.supported = dut.u_decode_stage.shape.known;
    else release dut.u_decode_stage.shape.supported;
  endtask

  // Younger instructions wait for the report of a fault-only-first load and see the trimmed vl
  task automatic test_fof_hold();
    report_t result;
    int vl;
    int first;
    int index;
    $display("dispatch: fault-only-first hold");
    force_supported(1'b1);
    setvl(16, 32, 0, vl);
    clear_reports();
    first = sent_log.size();
    next_mem_fault = 1'b1;
    next_mem_report = '0;
    next_mem_report.trim = 1'b1;
    next_mem_report.new_vl = 5;
    max_delay = 12;
    issue(vmem(1'b0, 3'd0, 1'b0, 2'b00, 1'b1, 5'b10000, 5'd10, 3'b110, 5'd4));
    issue(vadd_vv(8, 9, 10));
    issue(vsetvli(5'd0, 5'd0, vtypei(32, 0)));
    wait_reports(3, "vle32ff, vadd and vsetvli");
    max_delay = 4;
    check(reports.size() == 3 && reports[0].status == RPT_DONE, "vle32ff is done");
    check(reports.size() == 3 && reports[2].result == 5, $sformatf(
          "vsetvli behind vle32ff keeps the trimmed vl 5, got %0d", reports[2].result));
    index = -1;
    for (int i = first; i < sent_log.size(); i++) begin
      if (sent_log[i].insn.unit == UNIT_INT && sent_log[i].insn.op == INT_ADD) index = i;
    end
    check(index >= 0 && sent_log[index].insn.vl == 5, "vadd behind vle32ff runs at vl 5");
    drain("after the fault-only-first load");
    force_supported(1'b0);
  endtask

  // Integer and unordered FP reductions leave as a fold and a combine, ordered sums whole
  task automatic test_reduction_split();
    report_t result;
    int vl;
    int first;
    int fold_count;
    vinsn_t fold[$];
    vinsn_t combine[$];
    $display("dispatch: reduction fold and combine");
    setvl(32, 16, 1, vl);
    first = sent_log.size();
    run1(opv(6'b000000, 1'b1, 5'd8, 5'd2, MVV, 5'd1), result);
    run1(opv(6'b000111, 1'b0, 5'd8, 5'd2, MVV, 5'd3), result);
    run1(opv(6'b000001, 1'b1, 5'd8, 5'd2, FVV, 5'd4), result);
    run1(opv(6'b110001, 1'b1, 5'd8, 5'd2, IVV, 5'd5), result);
    run1(opv(6'b000011, 1'b1, 5'd8, 5'd2, FVV, 5'd6), result);
    run1(opv(6'b000101, 1'b0, 5'd8, 5'd2, FVV, 5'd0), result);
    for (int i = first; i < sent_log.size(); i++) begin
      if (sent_log[i].insn.fold) fold.push_back(sent_log[i].insn);
      else if (sent_log[i].insn.unit == UNIT_XLANE && sent_log[i].insn.op != XLN_RESHUFFLE)
        combine.push_back(sent_log[i].insn);
    end
    check(fold.size() == 5 && combine.size() == 6, $sformatf(
          "five folds and six reductions sent, got %0d and %0d", fold.size(), combine.size()));
    if (fold.size() == 5 && combine.size() == 6) begin
      check(fold[0].unit == UNIT_INT && fold[0].op == INT_ADD && fold[0].vd.base == 48
            && fold[0].vs1.base == 48 && fold[0].vs2.base == 8 && fold[0].vs2.emul_log2 == 1
            && fold[0].scalar == 0 && fold[0].vl == 32 && combine[0].vs2.base == 48
            && combine[0].vs2.emul_log2 == 0, "vredsum folds into v48 and combines from it");
      check(fold[1].op == INT_MAX && fold[1].vd.base == 49 && !fold[1].vm
            && fold[1].scalar == 64'h8000 && combine[1].vs2.base == 49 && !combine[1].vm,
            "masked vredmax uses v49 with the most negative e16 value");
      check(fold[2].unit == UNIT_FPU && fold[2].op == FPU_ADD && fold[2].vd.base == 48
            && fold[2].scalar == 64'h8000, "vfredusum starts from -0.0");
      check(fold[3].unit == UNIT_INT && fold[3].op == INT_WADD && fold[3].wide_dst
            && fold[3].wide_vs2 && fold[3].vd.eew == EW32 && fold[3].vs2.base == 49
            && fold[3].vs1.base == 8 && combine[3].wide_dst && combine[3].vd.eew == EW32
            && combine[3].vs1.eew == EW32 && combine[3].vs2.eew == EW32,
            "vwredsum folds into the wide vs2 accumulator at e32");
      check(combine[4].op == XLN_RED_FOSUM && combine[4].vs2.base == 8,
            "vfredosum is sent whole over its source group");
      check(fold[4].op == FPU_MIN && fold[4].scalar == 64'h7e00 && combine[5].vd.base == 0
            && combine[5].dst_layout == LAYOUT_MASK, "masked vfredmin into v0 keeps the mask layout");
    end
    setvl(512, 8, 3, vl);
    first = sent_log.size();
    run1(opv(6'b110000, 1'b1, 5'd8, 5'd2, IVV, 5'd1), result);
    fold_count = 0;
    for (int i = first; i < sent_log.size(); i++) begin
      if (sent_log[i].insn.fold && sent_log[i].insn.vl == 512
          && sent_log[i].insn.vs1.emul_log2 == 3) begin
        fold_count++;
      end
    end
    check(result.status == RPT_DONE && fold_count == 1,
          "vwredsumu over an LMUL=8 source folds all 512 elements");
    drain("after the reductions");
  endtask

// Reference model legality, vsetvl and smoke checks

module ref_directed_tb;

  import spw_fp_pkg::*;
  import spw_ref_fp_pkg::*;
  import spw_ref_dec_pkg::*;
  import spw_ref_pkg::*;

  // Sparse memory with identity translation and injected faults
  class test_mem extends ref_mem_cb;
    byte unsigned bytes[longint unsigned];
    int page_fault[longint unsigned];
    bit error_block[longint unsigned];

    function int translate(longint unsigned vaddr, bit is_store, output longint unsigned paddr);
      paddr = vaddr;
      if (page_fault.exists(vaddr >> 12)) return page_fault[vaddr>>12];
      return 0;
    endfunction

    function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = bytes.exists(paddr) ? bytes[paddr] : 8'h00;
      return error_block.exists(paddr >> 5);
    endfunction

    function bit write_byte(longint unsigned paddr, byte unsigned value);
      if (error_block.exists(paddr >> 5)) return 1;
      bytes[paddr] = value;
      return 0;
    endfunction
  endclass

  int passed;
  int failed;

  function automatic logic [63:0] mk_vtype(input int sew_bits, input logic [2:0] vlmul);
    return {56'd0, 1'b0, 1'b0, 3'($clog2(sew_bits / 8)), vlmul};
  endfunction

  localparam logic [2:0] M1 = 3'b000;
  localparam logic [2:0] M2 = 3'b001;
  localparam logic [2:0] M4 = 3'b010;
  localparam logic [2:0] M8 = 3'b011;
  localparam logic [2:0] MF2 = 3'b111;
  localparam logic [2:0] MF8 = 3'b101;

  // Instruction builders
  function automatic logic [31:0] opv(input logic [5:0] funct6, input bit vm, input int vs2,
                                      input int vs1, input logic [2:0] funct3, input int vd);
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), 7'b1010111};
  endfunction

  function automatic logic [31:0] vload(input int nf, input logic [1:0] mop, input bit vm,
                                        input int umop, input int rs1, input logic [2:0] width,
                                        input int vd);
    return {3'(nf - 1), 1'b0, mop, vm, 5'(umop), 5'(rs1), width, 5'(vd), 7'b0000111};
  endfunction

  function automatic logic [31:0] vstore(input int nf, input logic [1:0] mop, input bit vm,
                                         input int umop, input int rs1, input logic [2:0] width,
                                         input int vs3);
    return {3'(nf - 1), 1'b0, mop, vm, 5'(umop), 5'(rs1), width, 5'(vs3), 7'b0100111};
  endfunction

  function automatic logic [31:0] csr(input logic [11:0] number, input int rs1,
                                      input logic [2:0] funct3, input int rd);
    return {number, 5'(rs1), funct3, 5'(rd), 7'b1110011};
  endfunction

  function automatic logic [31:0] vsetvli(input int rd, input int rs1, input logic [10:0] zimm);
    return {1'b0, zimm, 5'(rs1), 3'b111, 5'(rd), 7'b1010111};
  endfunction

  function automatic logic [31:0] vsetivli(input int rd, input int uimm, input logic [9:0] zimm);
    return {2'b11, zimm, 5'(uimm), 3'b111, 5'(rd), 7'b1010111};
  endfunction

  function automatic logic [31:0] vsetvl(input int rd, input int rs1, input int rs2);
    return {7'b1000000, 5'(rs2), 5'(rs1), 3'b111, 5'(rd), 7'b1010111};
  endfunction

  function automatic void check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic void check_legal(input string name, input logic [31:0] insn,
                                      input logic [63:0] vtype, input int unsigned vstart,
                                      input logic [2:0] frm, input bit expected);
    bit got;
    got = legal(insn, vtype, 16, vstart, frm);
    if (got !== expected)
      $display("  %s: insn %08h legal=%0d, expected %0d", name, insn, got, expected);
    check(name, got === expected);
  endfunction

  function automatic void check_vsetvl(
      input string name, input logic [31:0] insn, input logic [63:0] rs1, input logic [63:0] rs2,
      input int unsigned old_vl, input logic [63:0] exp_vtype, input int unsigned exp_vl);
    logic [63:0] new_vtype;
    int unsigned new_vl;
    vsetvl_exec(insn, rs1, rs2, mk_vtype(8, M1), old_vl, new_vtype, new_vl);
    if (new_vtype !== exp_vtype || new_vl != exp_vl) begin
      $display("  %s: vtype %h vl %0d, expected %h %0d", name, new_vtype, new_vl, exp_vtype,
               exp_vl);
    end
    check(name, new_vtype === exp_vtype && new_vl == exp_vl);
  endfunction

  task automatic run_legality();
    logic [63:0] e8m1;
    logic [63:0] e16m1;
    logic [63:0] e32m1;
    logic [63:0] e32m2;
    logic [63:0] e32m8;
    logic [63:0] e64m1;
    logic [63:0] vill;
    e8m1  = mk_vtype(8, M1);
    e16m1 = mk_vtype(16, M1);
    e32m1 = mk_vtype(32, M1);
    e32m2 = mk_vtype(32, M2);
    e32m8 = mk_vtype(32, M8);
    e64m1 = mk_vtype(64, M1);
    vill  = 64'h8000_0000_0000_0000;
    $display("ref_directed: legality");

    // V spec 11.1, single-width add
    check_legal("vadd.vv e32m1", opv(6'b000000, 1, 2, 3, OPIVV, 1), e32m1, 0, 0, 1);

    // V spec 3.4.4, vill makes vtype-dependent instructions illegal
    check_legal("vadd.vv vill", opv(6'b000000, 1, 2, 3, OPIVV, 1), vill, 0, 0, 0);

    // V spec 3.4.2, group alignment at LMUL=2
    check_legal("vadd m2 aligned", opv(6'b000000, 1, 4, 6, OPIVV, 2), e32m2, 0, 0, 1);
    check_legal("vadd m2 odd vd", opv(6'b000000, 1, 4, 6, OPIVV, 1), e32m2, 0, 0, 0);
    check_legal("vadd m2 odd vs2", opv(6'b000000, 1, 5, 6, OPIVV, 2), e32m2, 0, 0, 0);
    check_legal("vadd m2 odd vs1", opv(6'b000000, 1, 4, 7, OPIVV, 2), e32m2, 0, 0, 0);

    // V spec 5.2, widening to EMUL 16 is reserved
    check_legal("vwadd.vv m8", opv(6'b110001, 1, 8, 16, OPMVV, 0), mk_vtype(16, M8), 0, 0, 0);
    check_legal("vwadd.vv e64", opv(6'b110001, 1, 8, 16, OPMVV, 0), e64m1, 0, 0, 0);

    // V spec 5.2, widening overlap only in the highest part of the destination
    check_legal("vwadd vs2 high", opv(6'b110001, 1, 1, 4, OPMVV, 0), e16m1, 0, 0, 1);
    check_legal("vwadd vs2 low", opv(6'b110001, 1, 0, 4, OPMVV, 0), e16m1, 0, 0, 0);
    check_legal("vwadd vs1 high", opv(6'b110001, 1, 4, 1, OPMVV, 0), e16m1, 0, 0, 1);
    check_legal("vwadd mf2 overlap", opv(6'b110001, 1, 0, 4, OPMVV, 0), mk_vtype(16, MF2), 0, 0, 0);
    check_legal("vwadd.wv vs2 same", opv(6'b110101, 1, 0, 4, OPMVV, 0), e16m1, 0, 0, 1);

    // V spec 5.2, narrowing overlap only in the lowest part of the source
    check_legal("vnsrl.wi v0,v0", opv(6'b101100, 1, 0, 3, OPIVI, 0), e16m1, 0, 0, 1);
    check_legal("vnsrl.wi v1,v0", opv(6'b101100, 1, 0, 3, OPIVI, 1), e16m1, 0, 0, 0);

    // V spec 5.2 and 11.3, extension example at LMUL=8
    check_legal("vzext.vf4 v0,v6", opv(6'b010010, 1, 6, 4, OPMVV, 0), e32m8, 0, 0, 1);
    check_legal("vzext.vf4 v0,v4", opv(6'b010010, 1, 4, 4, OPMVV, 0), e32m8, 0, 0, 0);
    check_legal("vzext.vf4 e16", opv(6'b010010, 1, 4, 4, OPMVV, 8), mk_vtype(16, M1), 0, 0, 0);
    check_legal("vsext.vf8 e64", opv(6'b010010, 1, 4, 3, OPMVV, 8), mk_vtype(64, M1), 0, 0, 1);

    // V spec 5.3, masked destination overlapping v0
    check_legal("vadd v0.t vd=v0", opv(6'b000000, 0, 2, 3, OPIVV, 0), e32m1, 0, 0, 0);
    check_legal("vmseq v0.t vd=v0", opv(6'b011000, 0, 2, 3, OPIVV, 0), e32m1, 0, 0, 1);
    check_legal("vredsum v0.t vd=v0", opv(6'b000000, 0, 2, 3, OPMVV, 0), e32m1, 0, 0, 1);

    // V spec 11.4, vadc needs vm=0 and a destination other than v0
    check_legal("vadc.vvm v1", opv(6'b010000, 0, 2, 3, OPIVV, 1), e32m1, 0, 0, 1);
    check_legal("vadc.vvm v0", opv(6'b010000, 0, 2, 3, OPIVV, 0), e32m1, 0, 0, 0);
    check_legal("vadc vm=1", opv(6'b010000, 1, 2, 3, OPIVV, 1), e32m1, 0, 0, 0);
    check_legal("vmadc.vv v0", opv(6'b010001, 1, 2, 3, OPIVV, 0), e32m1, 0, 0, 1);

    // V spec 5.2, compare destination overlapping its source
    check_legal("vmseq m2 vd=vs2", opv(6'b011000, 1, 2, 4, OPIVV, 2), e32m2, 0, 0, 1);
    check_legal("vmseq m2 vd=vs2+1", opv(6'b011000, 1, 2, 4, OPIVV, 3), e32m2, 0, 0, 0);

    // V spec 14, reductions need vstart=0
    check_legal("vredsum vstart0", opv(6'b000000, 1, 2, 3, OPMVV, 1), e32m1, 0, 0, 1);
    check_legal("vredsum vstart1", opv(6'b000000, 1, 2, 3, OPMVV, 1), e32m1, 1, 0, 0);
    check_legal("vwredsum m8", opv(6'b110001, 1, 8, 3, OPIVV, 1), mk_vtype(16, M8), 0, 0, 1);

    // V spec 15.2 and 15.3, vcpop and vfirst need vstart=0
    check_legal("vcpop vstart1", opv(6'b010000, 1, 2, 16, OPMVV, 1), e32m1, 1, 0, 0);
    check_legal("vfirst vstart0", opv(6'b010000, 1, 2, 17, OPMVV, 1), e32m1, 0, 0, 1);

    // V spec 15.4, vmsbf destination must not overlap its source
    check_legal("vmsbf v2,v2", opv(6'b010100, 1, 2, 1, OPMVV, 2), e32m1, 0, 0, 0);
    check_legal("vmsbf v3,v2", opv(6'b010100, 1, 2, 1, OPMVV, 3), e32m1, 0, 0, 1);
    check_legal("vmsbf v0.t vd=v0", opv(6'b010100, 0, 2, 1, OPMVV, 0), e32m1, 0, 0, 0);

    // V spec 15.8 and 15.9, viota and vid
    check_legal("viota vd=vs2", opv(6'b010100, 1, 2, 16, OPMVV, 2), e32m1, 0, 0, 0);
    check_legal("vid vs2=0", opv(6'b010100, 1, 0, 17, OPMVV, 2), e32m1, 0, 0, 1);
    check_legal("vid vs2=1", opv(6'b010100, 1, 1, 17, OPMVV, 2), e32m1, 0, 0, 0);

    // Zvfh and V spec 13, FP element widths
    check_legal("vfadd e8", opv(6'b000000, 1, 2, 3, OPFVV, 1), e8m1, 0, 0, 0);
    check_legal("vfadd e16", opv(6'b000000, 1, 2, 3, OPFVV, 1), e16m1, 0, 0, 1);
    check_legal("vfwadd e32", opv(6'b110000, 1, 2, 3, OPFVV, 4), e32m1, 0, 0, 1);
    check_legal("vfwadd e64", opv(6'b110000, 1, 2, 3, OPFVV, 4), e64m1, 0, 0, 0);
    check_legal("vfwcvt.f.x e8", opv(6'b010010, 1, 2, 11, OPFVV, 4), e8m1, 0, 0, 1);
    check_legal("vfwcvt.f.f e8", opv(6'b010010, 1, 2, 12, OPFVV, 4), e8m1, 0, 0, 0);
    check_legal("vfncvt.x.f e8", opv(6'b010010, 1, 2, 17, OPFVV, 4), e8m1, 0, 0, 1);
    check_legal("vfncvt.f.f e8", opv(6'b010010, 1, 2, 20, OPFVV, 4), e8m1, 0, 0, 0);

    // V spec 13, reserved rounding modes for instructions that round
    check_legal("vfadd frm5", opv(6'b000000, 1, 2, 3, OPFVV, 1), e32m1, 0, 5, 0);
    check_legal("vfadd frm7", opv(6'b000000, 1, 2, 3, OPFVV, 1), e32m1, 0, 7, 0);
    check_legal("vfadd frm4", opv(6'b000000, 1, 2, 3, OPFVV, 1), e32m1, 0, 4, 1);
    check_legal("vfsgnj frm5", opv(6'b001000, 1, 2, 3, OPFVV, 1), e32m1, 0, 5, 1);

    // V spec 7.3, load EMUL from EEW
    check_legal("vle32 e8 v4", vload(1, 2'b00, 1, 0, 10, 3'b110, 4), e8m1, 0, 0, 1);
    check_legal("vle32 e8 v1", vload(1, 2'b00, 1, 0, 10, 3'b110, 1), e8m1, 0, 0, 0);
    check_legal("vle64 e8 m2", vload(1, 2'b00, 1, 0, 10, 3'b111, 0), mk_vtype(8, M2), 0, 0, 0);
    check_legal("vle8 width1", vload(1, 2'b00, 1, 0, 10, 3'b001, 0), e8m1, 0, 0, 0);
    check_legal("vle8 v0.t vd=v0", vload(1, 2'b00, 0, 0, 10, 3'b000, 0), e8m1, 0, 0, 0);

    // V spec 7.8, segment group limits
    check_legal("vlseg4e32 m4", vload(4, 2'b00, 1, 0, 10, 3'b110, 0), mk_vtype(32, M4), 0, 0, 0);
    check_legal("vlseg4e32 m2", vload(4, 2'b00, 1, 0, 10, 3'b110, 8), e32m2, 0, 0, 1);
    check_legal("vlseg4e32 m2 v26", vload(4, 2'b00, 1, 0, 10, 3'b110, 26), e32m2, 0, 0, 0);

    // V spec 7.8.3, indexed segment destination must not overlap the index
    check_legal("vluxseg2ei32 overlap", vload(2, 2'b01, 1, 3, 10, 3'b110, 2), e32m1, 0, 0, 0);

    // V spec 5.2 through 7.6, indexed load with narrower index in the destination
    check_legal("vluxei8 e32 overlap", vload(1, 2'b01, 1, 1, 10, 3'b000, 1), e32m1, 0, 0, 0);

    // V spec 7.9, whole-register loads ignore vtype and need aligned groups
    check_legal("vl2re32 v2 vill", vload(2, 2'b00, 1, 8, 10, 3'b110, 2), vill, 0, 0, 1);
    check_legal("vl2re32 v1", vload(2, 2'b00, 1, 8, 10, 3'b110, 1), e32m1, 0, 0, 0);
    check_legal("vl3re32", vload(3, 2'b00, 1, 8, 10, 3'b110, 0), e32m1, 0, 0, 0);
    check_legal("vs1r width6", vstore(1, 2'b00, 1, 8, 10, 3'b110, 0), e32m1, 0, 0, 0);

    // V spec 7.4, mask load needs EEW=8
    check_legal("vlm.v", vload(1, 2'b00, 1, 11, 10, 3'b000, 3), e32m1, 0, 0, 1);
    check_legal("vlm e16", vload(1, 2'b00, 1, 11, 10, 3'b101, 3), e32m1, 0, 0, 0);

    // V spec 16.6, whole-register moves
    check_legal("vmv2r v2,v4", opv(6'b100111, 1, 4, 1, OPIVI, 2), e32m1, 0, 0, 1);
    check_legal("vmv2r v3,v4", opv(6'b100111, 1, 4, 1, OPIVI, 3), e32m1, 0, 0, 0);
    check_legal("vmv3r", opv(6'b100111, 1, 4, 2, OPIVI, 4), e32m1, 0, 0, 0);
    check_legal("vmv1r vill", opv(6'b100111, 1, 4, 0, OPIVI, 5), vill, 0, 0, 1);

    // V spec 16.3 and 16.4, slides and gathers
    check_legal("vrgather.vv vd=vs2", opv(6'b001100, 1, 2, 4, OPIVV, 2), e32m1, 0, 0, 0);
    check_legal("vrgather.vv vd=vs1", opv(6'b001100, 1, 2, 4, OPIVV, 4), e32m1, 0, 0, 0);
    check_legal("vslideup vd=vs2", opv(6'b001110, 1, 2, 4, OPIVX, 2), e32m1, 0, 0, 0);
    check_legal("vslidedown vd=vs2", opv(6'b001111, 1, 2, 4, OPIVX, 2), e32m1, 0, 0, 1);
    check_legal("vrgatherei16 e8 m8", opv(6'b001110, 1, 8, 16, OPIVV, 0), mk_vtype(8, M8), 0, 0, 0);

    // V spec 16.5, vcompress
    check_legal("vcompress vm=0", opv(6'b010111, 0, 2, 4, OPMVV, 8), e32m1, 0, 0, 0);
    check_legal("vcompress vd=vs1", opv(6'b010111, 1, 2, 4, OPMVV, 4), e32m1, 0, 0, 0);
    check_legal("vcompress", opv(6'b010111, 1, 2, 4, OPMVV, 8), e32m1, 0, 0, 1);

    // V spec 11.16 and 16.1, moves
    check_legal("vmv.v.v vs2=1", opv(6'b010111, 1, 1, 4, OPIVV, 8), e32m1, 0, 0, 0);
    check_legal("vmv.x.s masked", opv(6'b010000, 0, 2, 0, OPMVV, 8), e32m1, 0, 0, 0);
    check_legal("vmv.x.s", opv(6'b010000, 1, 3, 0, OPMVV, 8), e32m8, 0, 0, 1);

    // V spec 14.2 to 14.4, reduction widths and rounding modes
    check_legal("vwredsum e64", opv(6'b110001, 1, 8, 3, OPIVV, 1), e64m1, 0, 0, 0);
    check_legal("vfwredusum e64", opv(6'b110001, 1, 8, 3, OPFVV, 1), e64m1, 0, 0, 0);
    check_legal("vfredosum frm5", opv(6'b000011, 1, 8, 3, OPFVV, 1), e32m1, 0, 5, 0);
    check_legal("vfredmax frm5", opv(6'b000111, 1, 8, 3, OPFVV, 1), e32m1, 0, 5, 1);
    check_legal("vfredmin e8", opv(6'b000101, 1, 8, 3, OPFVV, 1), e8m1, 0, 0, 0);

    // V spec 15.1, mask logicals are unmasked only
    check_legal("vmand masked", opv(6'b011001, 0, 8, 3, OPMVV, 1), e32m1, 0, 0, 0);
    check_legal("vmand", opv(6'b011001, 1, 8, 3, OPMVV, 1), e32m8, 0, 0, 1);

    // V spec 16.1 and 16.2, scalar moves
    check_legal("vmv.s.x vs2=1", opv(6'b010000, 1, 1, 3, OPMVX, 1), e32m1, 0, 0, 0);
    check_legal("vmv.s.x m8 v3", opv(6'b010000, 1, 0, 3, OPMVX, 3), e32m8, 0, 0, 1);
    check_legal("vfmv.f.s e8", opv(6'b010000, 1, 2, 0, OPFVV, 1), e8m1, 0, 0, 0);
    check_legal("vfmv.s.f vs2=2", opv(6'b010000, 1, 2, 1, OPFVF, 1), e32m1, 0, 0, 0);

    // V spec 11.3, extension source EEW below 8
    check_legal("vsext.vf2 e8", opv(6'b010010, 1, 4, 7, OPMVV, 8), e8m1, 0, 0, 0);
    check_legal("vzext.vf2 e16 mf4", opv(6'b010010, 1, 4, 6, OPMVV, 8), mk_vtype(16, 3'b110), 0, 0,
                1);

    // V spec 7.2 and 7.3, mew and index EMUL
    check_legal("vle8 mew", vload(1, 2'b00, 1, 0, 10, 3'b000, 0) | 32'h1000_0000, e8m1, 0, 0, 0);
    check_legal("vluxei64 e8 m8", vload(1, 2'b01, 1, 8, 10, 3'b111, 16), mk_vtype(8, M8), 0, 0, 0);
    check_legal("vsuxei16 index v8", vstore(1, 2'b11, 1, 8, 10, 3'b101, 0), e8m1, 0, 0, 1);
    check_legal("vsuxei16 index v9", vstore(1, 2'b11, 1, 9, 10, 3'b101, 0), e8m1, 0, 0, 0);
    check_legal("vse8 fof sumop", vstore(1, 2'b00, 1, 16, 10, 3'b000, 0), e8m1, 0, 0, 0);
    check_legal("vlseg2e8ff", vload(2, 2'b00, 1, 16, 10, 3'b000, 2), e8m1, 0, 0, 1);
    check_legal("vlse32 masked v1", vload(1, 2'b10, 0, 5, 10, 3'b110, 1), e32m1, 0, 0, 1);

    // Forwarded CSRs, read-only ones refuse writes
    check_legal("csrr vl", csr(CSR_VL, 0, 3'b010, 5), e32m1, 0, 0, 1);
    check_legal("csrw vl", csr(CSR_VL, 5, 3'b001, 0), e32m1, 0, 0, 0);
    check_legal("csrw vstart", csr(CSR_VSTART, 5, 3'b001, 0), vill, 0, 0, 1);
    check_legal("csrr mstatus", csr(12'h300, 0, 3'b010, 5), e32m1, 0, 0, 0);

    // V spec 6, vset{i}vl{i} never depend on vtype
    check_legal("vsetvli vill", vsetvli(1, 2, 11'h010), vill, 0, 0, 1);
    check_legal("vsetvl bit30", vsetvl(1, 2, 3) | 32'h4000_0000, e32m1, 0, 0, 1);
    check_legal("vsetvl funct7", vsetvl(1, 2, 3) | 32'h0200_0000, e32m1, 0, 0, 0);
  endtask

  task automatic run_vsetvl();
    $display("ref_directed: vsetvl");

    // V spec 6.3, vl = min(AVL, VLMAX)
    check_vsetvl("e32m1 avl100", vsetvli(1, 2, 11'(mk_vtype(32, M1))), 100, 0, 0, mk_vtype(32, M1),
                 16);
    check_vsetvl("e32m1 avl10", vsetvli(1, 2, 11'(mk_vtype(32, M1))), 10, 0, 0, mk_vtype(32, M1),
                 10);

    // V spec 6.2, rs1=x0 and rd!=x0 requests VLMAX
    check_vsetvl("e8m8 vlmax", vsetvli(1, 0, 11'(mk_vtype(8, M8))), 0, 0, 0, mk_vtype(8, M8), 512);

    // V spec 6.2, rs1=x0 and rd=x0 keeps vl
    check_vsetvl("keep vl", vsetvli(0, 0, 11'(mk_vtype(32, M1))), 99, 0, 5, mk_vtype(32, M1), 5);

    // V spec 6.2, vsetivli takes the AVL from uimm
    check_vsetvl("vsetivli e64", vsetivli(1, 31, 10'(mk_vtype(64, M1))), 0, 0, 0, mk_vtype(64, M1),
                 8);
    check_vsetvl("e8 mf8", vsetivli(1, 31, 10'(mk_vtype(8, MF8))), 0, 0, 0, mk_vtype(8, MF8), 8);

    // V spec 6.1, policy bits are kept
    check_vsetvl("vta vma", vsetvli(1, 2, 11'h0d0), 7, 0, 0, 64'h0d0, 7);

    // V spec 3.4.2 and 3.4.4, unsupported settings set vill and clear vl
    check_vsetvl("e64 mf2", vsetvli(1, 2, 11'(mk_vtype(64, MF2))), 4, 0, 0, VTYPE_VILL, 0);
    check_vsetvl("lmul 100", vsetvli(1, 2, 11'h004), 4, 0, 0, VTYPE_VILL, 0);
    check_vsetvl("e128", vsetvli(1, 2, 11'h020), 4, 0, 0, VTYPE_VILL, 0);
    check_vsetvl("zimm bit 8", vsetvli(1, 2, 11'h100), 4, 0, 0, VTYPE_VILL, 0);
    check_vsetvl("vsetvl bit 8", vsetvl(1, 2, 3), 4, 64'h100, 0, VTYPE_VILL, 0);
    check_vsetvl("vsetvl vill", vsetvl(1, 2, 3), 4, VTYPE_VILL, 0, VTYPE_VILL, 0);
    check_vsetvl("vsetvl e16m2", vsetvl(1, 2, 3), 1000, mk_vtype(16, M2), 0, mk_vtype(16, M2), 64);
  endtask

  // Short programs through step()
  task automatic run_smoke();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    logic [63:0] base;
    $display("ref_directed: model smoke");
    mem   = new();
    model = new(mem);
    base  = 64'h1000;
    for (int i = 0; i < 256; i++) mem.bytes[base+64'(i)] = 8'(i);

    // vsetvli e32m1 with AVL 10, then vle32 and vadd.vi
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(32, M1))), 10, 0, 0, 1);
    check("vsetvli result", report.result_valid && report.result == 10 && model.vl == 10);
    report = model.step(vload(1, 2'b00, 1, 0, 10, 3'b110, 4), base, 0, 0, 2);
    check("vle32 done", report.status == 0 && model.vreg[4][4] == 8'd4);
    report = model.step(opv(6'b000000, 1, 4, 1, OPIVI, 5), 0, 0, 0, 3);
    check("vadd.vi", model.vreg[5][0] == 8'd1 && model.vreg[5][4] == 8'd5);

    // vmv.x.s sign-extends element 0
    model.vreg[6][0] = 8'hfe;
    model.vreg[6][1] = 8'hff;
    model.vreg[6][2] = 8'hff;
    model.vreg[6][3] = 8'hff;
    report = model.step(opv(6'b010000, 1, 6, 0, OPMVV, 7), 0, 0, 0, 4);
    check("vmv.x.s", report.result_valid && report.result == 64'hffff_ffff_ffff_fffe);

    // Page fault at element 5 of a load
    mem.page_fault[64'h2] = 1;
    report = model.step(vload(1, 2'b00, 1, 0, 10, 3'b110, 8), 64'h2000 - 20, 0, 0, 5);
    check("vle32 page fault",
          report.status == 2 && report.cause == 13 && report.vstart == 5 &&
          report.tval == 64'h2000 && model.vstart == 5);

    // Resume from vstart, after the fault is removed
    mem.page_fault.delete(64'h2);
    report = model.step(vload(1, 2'b00, 1, 0, 10, 3'b110, 8), 64'h2000 - 20, 0, 0, 6);
    check("vle32 resumed", report.status == 0 && model.vstart == 0);

    // Misaligned store traps before translation
    report = model.step(vstore(1, 2'b00, 1, 0, 10, 3'b110, 4), base + 2, 0, 0, 7);
    check("vse32 misaligned", report.status == 2 && report.cause == 6 && report.vstart == 0);

    // Fault-only-first trims vl past element 0
    mem.page_fault[64'h3] = 1;
    report = model.step(vload(1, 2'b00, 1, 16, 10, 3'b110, 8), 64'h3000 - 12, 0, 0, 8);
    check("vle32ff trim", report.status == 0 && model.vl == 3);
    mem.page_fault.delete(64'h3);

    // AXI read error leaves the element and records the first error only
    mem.error_block[(base+64'h40)>>5] = 1;
    mem.error_block[(base+64'h60)>>5] = 1;
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(8, M1))), 64, 0, 0, 9);
    model.vreg[9] = '{default: 8'haa};
    report = model.step(vload(1, 2'b00, 1, 0, 10, 3'b000, 9), base + 64'h30, 0, 0, 10);
    check("vle8 AXI error",
          report.status == 0 && model.vreg[9][0] == 8'h30 &&
          model.vreg[9][16] == 8'haa && model.err_pending() && model.err_addr == 56'h1040 &&
          model.err_info[1] && model.err_info[15:8] == 8'd10);

    // Read and clear the error record
    report = model.step(csr(CSR_SPWERRINFO, 1, 3'b101, 5), 0, 0, 0, 11);
    check("spwerrinfo clear", report.result[0] && !model.err_pending());

    // CSR writes return the old value
    report = model.step(csr(CSR_VXRM, 0, 3'b101, 5) | (32'd2 << 15), 0, 0, 0, 12);
    check("csrrwi vxrm", report.result == 0 && model.vxrm == 2);
    report = model.step(csr(CSR_VLENB, 0, 3'b010, 5), 0, 0, 0, 13);
    check("csrr vlenb", report.result == 64);

    // Illegal instruction changes nothing
    report = model.step(csr(CSR_VL, 5, 3'b001, 0), 7, 0, 0, 14);
    check("csrw vl illegal", report.status == 1 && report.cause == 2 && report.tval == 64'(csr(
          CSR_VL, 5, 3'b001, 0)) && model.vl == 64);

    // vcpop and vfirst at vl=0
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(8, M1))), 0, 0, 0, 15);
    report = model.step(opv(6'b010000, 1, 5, 16, OPMVV, 1), 0, 0, 0, 16);
    check("vcpop vl0", report.result_valid && report.result == 0);
    report = model.step(opv(6'b010000, 1, 5, 17, OPMVV, 1), 0, 0, 0, 17);
    check("vfirst vl0", report.result_valid && report.result == '1);

    // vfadd.vf with an improperly boxed f16 scalar uses the canonical NaN
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(16, M1))), 1, 0, 0, 18);
    report = model.step(opv(6'b000000, 1, 4, 1, OPFVF, 12), 0, 0, 64'h0000_0000_0000_3c00, 19);
    check("vfadd.vf unboxed", {model.vreg[12][1], model.vreg[12][0]} == 16'h7e00);

    // vfmv.f.s NaN-boxes f16
    model.vreg[13][0] = 8'h00;
    model.vreg[13][1] = 8'h3c;
    report = model.step(opv(6'b010000, 1, 13, 0, OPFVV, 1), 0, 0, 0, 20);
    check("vfmv.f.s box", report.result == 64'hffff_ffff_ffff_3c00);
  endtask

  // Worked examples of the specification through step()
  task automatic run_examples();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    fflags_t flags;
    logic [63:0] result;
    $display("ref_directed: specification examples");
    mem = new();
    model = new(mem);

    // V spec 13.9 and 13.10, estimate examples at SEW=32
    flags = '0;
    result = fp_rsqrt7(64'h0071_8abc, FMT_F32, flags);
    check("vfrsqrt7 0x00718abc", result == 64'h5f08_0000 && flags == 0);
    result = fp_rsqrt7(64'h7f76_5432, FMT_F32, flags);
    check("vfrsqrt7 0x7f765432", result == 64'h1f82_0000 && flags == 0);
    result = fp_rec7(64'h0071_8abc, FMT_F32, RM_RNE, flags);
    check("vfrec7 0x00718abc", result == 64'h7e90_0000 && flags == 0);
    result = fp_rec7(64'h7f76_5432, FMT_F32, RM_RNE, flags);
    check("vfrec7 0x7f765432", result == 64'h0021_4000 && flags == 0);
    result = fp_rec7(64'h0000_0001, FMT_F32, RM_RTZ, flags);
    check("vfrec7 tiny RTZ", result == 64'h7f7f_ffff && flags == 5'b00101);

    // V spec 15.8, viota example unmasked and masked
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(8, M1))), 8, 0, 0, 1);
    model.vreg[2][0] = 8'b1001_0001;
    report = model.step(opv(6'b010100, 1, 2, 16, OPMVV, 4), 0, 0, 0, 2);
    check("viota unmasked",
          model.vreg[4][0] == 0 && model.vreg[4][3] == 1 &&
          model.vreg[4][4] == 1 && model.vreg[4][5] == 2 && model.vreg[4][7] == 2);
    model.vreg[0][0] = 8'b1110_1011;
    for (int i = 0; i < 8; i++) model.vreg[4][i] = 8'(9 - i);
    report = model.step(opv(6'b010100, 0, 2, 16, OPMVV, 4), 0, 0, 0, 3);
    check("viota masked",
          model.vreg[4][0] == 0 && model.vreg[4][1] == 1 &&
          model.vreg[4][2] == 7 && model.vreg[4][3] == 1 && model.vreg[4][4] == 5 &&
          model.vreg[4][5] == 1 && model.vreg[4][7] == 1);

    // V spec 15.4, vmsbf masked example with v0 = 11000011 and v3 = 10010100
    model.vreg[0][0] = 8'b1100_0011;
    model.vreg[3][0] = 8'b1001_0100;
    model.vreg[2][0] = 8'b0000_0000;
    report = model.step(opv(6'b010100, 0, 3, 1, OPMVV, 2), 0, 0, 0, 4);
    check("vmsbf masked", model.vreg[2][0] == 8'b0100_0011);

    // V spec 15.5 and 15.6, vmsif and vmsof on the same operands
    model.vreg[2][0] = 8'b0000_0000;
    report = model.step(opv(6'b010100, 1, 3, 3, OPMVV, 2), 0, 0, 0, 4);
    check("vmsif unmasked", model.vreg[2][0] == 8'b0000_0111);
    model.vreg[2][0] = 8'b0000_0000;
    report = model.step(opv(6'b010100, 0, 3, 3, OPMVV, 2), 0, 0, 0, 4);
    check("vmsif masked", model.vreg[2][0] == 8'b1100_0011);
    model.vreg[2][0] = 8'b0000_0000;
    report = model.step(opv(6'b010100, 1, 3, 2, OPMVV, 2), 0, 0, 0, 4);
    check("vmsof unmasked", model.vreg[2][0] == 8'b0000_0100);
    model.vreg[2][0] = 8'b0000_0000;
    report = model.step(opv(6'b010100, 0, 3, 2, OPMVV, 2), 0, 0, 0, 4);
    check("vmsof masked", model.vreg[2][0] == 8'b1000_0000);

    // V spec 16.5, vcompress packs the selected elements
    for (int i = 0; i < 8; i++) model.vreg[8][i] = 8'(8'h61 + i);
    for (int i = 0; i < 8; i++) model.vreg[9][i] = 8'hee;
    model.vreg[1][0] = 8'b1001_1010;
    report = model.step(opv(6'b010111, 1, 8, 1, OPMVV, 9), 0, 0, 0, 5);
    check("vcompress",
          model.vreg[9][0] == 8'h62 && model.vreg[9][1] == 8'h64 &&
          model.vreg[9][2] == 8'h65 && model.vreg[9][3] == 8'h68 && model.vreg[9][4] == 8'hee);

    // V spec 16.4, vrgather index at or past VLMAX gives 0
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(8, M1))), 4, 0, 0, 6);
    model.vreg[10][0] = 8'd3;
    model.vreg[10][1] = 8'd64;
    model.vreg[10][2] = 8'd255;
    model.vreg[10][3] = 8'd0;
    report = model.step(opv(6'b001100, 1, 8, 10, OPIVV, 12), 0, 0, 0, 7);
    check("vrgather",
          model.vreg[12][0] == 8'h64 && model.vreg[12][1] == 0 &&
          model.vreg[12][2] == 0 && model.vreg[12][3] == 8'h61);

    // V spec 12.3, vsmul saturates -1 * -1 and sets vxsat
    model.vreg[13][0] = 8'h80;
    model.vreg[14][0] = 8'h80;
    model.vreg[13][1] = 8'h40;
    model.vreg[14][1] = 8'h40;
    report = model.step(opv(6'b100111, 1, 13, 14, OPIVV, 15), 0, 0, 0, 8);
    check("vsmul", model.vreg[15][0] == 8'h7f && model.vreg[15][1] == 8'h20 && model.vxsat);

    // V spec 12.5, vnclipu with vxrm rnu rounds 0x0180 >> 8 up to 2
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(8, M1))), 1, 0, 0, 9);
    model.vreg[16][0] = 8'h80;
    model.vreg[16][1] = 8'h01;
    report = model.step(opv(6'b101110, 1, 16, 8, OPIVI, 18), 0, 0, 0, 10);
    check("vnclipu.wi rnu", model.vreg[18][0] == 8'd2);

    // V spec 11.11, vdiv by zero and overflow
    model.vreg[18][0] = 8'h80;
    model.vreg[19][0] = 8'hff;
    report = model.step(opv(6'b100001, 1, 18, 19, OPMVV, 20), 0, 0, 0, 11);
    check("vdiv overflow", model.vreg[20][0] == 8'h80);
    report = model.step(opv(6'b100001, 1, 18, 0, OPMVX, 20), 0, 0, 0, 12);
    check("vdiv by zero", model.vreg[20][0] == 8'hff);

    // V spec 13.6, vfmacc.vf at f32 with a boxed scalar: 2 * 3 + 1
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(32, M1))), 1, 0, 0, 13);
    {model.vreg[21][3], model.vreg[21][2], model.vreg[21][1], model.vreg[21][0]} = 32'h4040_0000;
    {model.vreg[22][3], model.vreg[22][2], model.vreg[22][1], model.vreg[22][0]} = 32'h3f80_0000;
    report = model.step(opv(6'b101100, 1, 21, 1, OPFVF, 22), 0, 0, 64'hffff_ffff_4000_0000, 14);
    check("vfmacc.vf",
          {model.vreg[22][3], model.vreg[22][2], model.vreg[22][1],
                        model.vreg[22][0]} == 32'h40e0_0000);

    // V spec 13.3, vfwadd.vv f16 subnormal plus one into f32
    report = model.step(vsetvli(1, 2, 11'(mk_vtype(16, M1))), 1, 0, 0, 15);
    {model.vreg[24][1], model.vreg[24][0]} = 16'h0002;
    {model.vreg[25][1], model.vreg[25][0]} = 16'h3c00;
    report = model.step(opv(6'b110000, 1, 24, 25, OPFVV, 26), 0, 0, 0, 16);
    check("vfwadd.vv subnormal",
          {model.vreg[26][3], model.vreg[26][2], model.vreg[26][1],
                                  model.vreg[26][0]} == 32'h3f80_0001);
  endtask

  // Random instruction words on random state, checking the invariants of every report
  task automatic run_random(input int count);
    test_mem mem;
    ref_model model;
    ref_report_t report;
    logic [31:0] insn;
    logic [11:0] csr_number;
    int unsigned kind;
    int unsigned width;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [63:0] old_vtype;
    int unsigned old_vl;
    int unsigned old_vstart;
    bit was_legal;
    bit regs_same;
    int bad;
    int illegal;
    int traps;
    $display("ref_directed: %0d random instructions", count);
    mem = new();
    model = new(mem);
    mem.page_fault[64'h5] = 1;
    mem.page_fault[64'h7] = 2;
    mem.error_block[64'h4000>>5] = 1;
    foreach (model.vreg[r, j]) model.vreg[r][j] = 8'($urandom);
    bad = 0;
    illegal = 0;
    traps = 0;

    for (int n = 0; n < count; n++) begin
      // Draw an instruction class, then random fields
      insn = $urandom;
      kind = $urandom % 10;
      case (kind)
        0: insn = vsetvli(int'(insn[11:7]), int'(insn[19:15]), 11'($urandom % 256));
        1, 2: insn[6:0] = 7'b0000111;
        3: insn[6:0] = 7'b0100111;
        4: begin
          csr_number = (insn[31]) ? 12'h008 + 12'($urandom % 8) : 12'hC20 + 12'($urandom % 3);
          insn = csr(csr_number, int'(insn[19:15]), insn[14:12], int'(insn[11:7]));
        end
        default: insn[6:0] = 7'b1010111;
      endcase
      if (insn[6:0] inside {7'b0000111, 7'b0100111}) begin
        width = $urandom % 4;
        insn[14:12] = (width == 0) ? 3'b000 : 3'(4 + width);
        insn[28] = ($urandom % 16 == 0);
      end
      rs1 = 64'h3000 + 64'($urandom % 16384);
      rs2 = 64'($signed(8'($urandom)));
      if ($urandom % 4 == 0) model.frm = 3'($urandom % 8);
      if ($urandom % 8 == 0) model.vstart = $urandom % 16;

      old_vtype = model.vtype;
      old_vl = model.vl;
      old_vstart = model.vstart;
      was_legal = legal(insn, model.vtype, model.vl, model.vstart, model.frm);
      model.vreg[31][63] = 8'h5a;
      report = model.step(insn, rs1, rs2, {32'hffff_ffff, $urandom}, 8'(n));

      // Illegal instructions change nothing
      if (!was_legal) begin
        illegal++;
        regs_same = (model.vreg[31][63] == 8'h5a);
        if (report.status != 1 || report.cause != 2 || report.tval != 64'(insn) ||
            model.vtype != old_vtype || model.vl != old_vl || model.vstart != old_vstart ||
            !regs_same) begin
          bad++;
          if (bad <= 5) $display("  illegal %08h: report %p", insn, report);
        end
        continue;
      end

      // Legal instructions complete with vstart 0 or trap with it set
      if (report.status == 2) begin
        traps++;
        if (!(report.cause inside {6'd4, 6'd5, 6'd6, 6'd7, 6'd13, 6'd15}) ||
            model.vstart != report.vstart) begin
          bad++;
          if (bad <= 5) $display("  trap %08h: report %p", insn, report);
        end
      end else if (report.status != 0 || (insn[6:0] != 7'b1110011 && model.vstart != 0)) begin
        bad++;
        if (bad <= 5) $display("  done %08h: report %p vstart %0d", insn, report, model.vstart);
      end

      // vl never exceeds VLMAX, and vill clears it
      if (model.vtype[63] ? model.vl != 0 : model.vl > ref_dec::vlmax_of(model.vtype)) begin
        bad++;
        if (bad <= 5) $display("  vl %0d with vtype %h after %08h", model.vl, model.vtype, insn);
      end
    end
    $display("ref_directed: %0d illegal, %0d traps, %0d invariant failures", illegal, traps, bad);
    check("random invariants", bad == 0);
  endtask

  // Integer and fixed-point vectors through step(), one element at vl=1
  task automatic run_int_vectors();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    string path;
    int fd;
    int count;
    int mismatches;
    logic [31:0] insn;
    int sew;
    int vxrm;
    int carry;
    int bits;
    int vxsat;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] old;
    logic [63:0] expected;
    logic [63:0] result;

    $display("ref_directed: integer and fixed-point vectors");
    if (!$value$plusargs("int_vectors=%s", path)) begin
      $display("FAIL ref_directed: +int_vectors=FILE is required");
      failed++;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL ref_directed: cannot open %s", path);
      failed++;
      return;
    end
    mem = new();
    model = new(mem);
    count = 0;
    mismatches = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h",
        insn,
        sew,
        vxrm,
        carry,
        a,
        b,
        old,
        bits,
        expected,
        vxsat
    ) == 10) begin
      // Set up vl=1 and the operands of element 0
      report = model.step(vsetvli(1, 2, 11'(mk_vtype(sew, M1))), 1, 0, 0, 1);
      model.vxrm = 2'(vxrm);
      model.vxsat = 0;
      for (int k = 0; k < 8; k++) begin
        model.vreg[16][k] = a[8*k+:8];
        model.vreg[24][k] = b[8*k+:8];
        model.vreg[8][k]  = old[8*k+:8];
      end
      model.vreg[0][0] = 8'(carry);

      // Execute and read element 0 or mask bit 0 of vd
      report = model.step(insn, b, 0, 0, 2);
      result = '0;
      if (bits == 1) begin
        result[0] = model.vreg[8][0][0];
      end else begin
        for (int k = 0; k < bits / 8; k++) result[8*k+:8] = model.vreg[8][k];
      end
      count++;
      if (report.status != 0 || result !== expected || model.vxsat != vxsat[0]) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display(
              "  insn %08h sew %0d vxrm %0d carry %0d a %h b %h old %h: got %h vxsat %0d status %0d, expected %h vxsat %0d",
              insn, sew, vxrm, carry, a, b, old, result, model.vxsat, report.status, expected,
              vxsat);
        end
      end
    end
    $fclose(fd);
    $display("ref_directed: %0d integer vectors, %0d mismatches", count, mismatches);
    check("integer vectors", count > 0 && mismatches == 0);
  endtask

  // FP reductions through step(), against the fold and tree order computed in Python
  task automatic run_red_vectors();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    string path;
    int fd;
    int count;
    int mismatches;
    logic [31:0] insn;
    int sew;
    int vlmul;
    int vl;
    int frm_value;
    logic [63:0] vs1;
    logic [63:0] expected;
    logic [7:0] expected_flags;
    logic [63:0] result;
    int acc_bytes;

    $display("ref_directed: FP reduction vectors");
    if (!$value$plusargs("red_vectors=%s", path)) begin
      $display("FAIL ref_directed: +red_vectors=FILE is required");
      failed++;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL ref_directed: cannot open %s", path);
      failed++;
      return;
    end
    mem = new();
    model = new(mem);
    count = 0;
    mismatches = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h %h", insn, sew, vlmul, vl, frm_value, vs1, expected,
        expected_flags
    ) == 8) begin
      // Set vtype and vl, then the operands
      report = model.step(vsetvli(1, 2, 11'(mk_vtype(sew, 3'(vlmul)))), 64'(vl), 0, 0, 1);
      model.frm = 3'(frm_value);
      model.fflags = '0;
      acc_bytes = (insn[31:26] inside {6'b110001, 6'b110011}) ? sew / 4 : sew / 8;
      foreach (model.vreg[r, j]) model.vreg[r][j] = 8'h5a;
      for (int k = 0; k < acc_bytes; k++) model.vreg[8][k] = vs1[8*k+:8];
      for (int i = 0; i < vl; i++) begin
        int active_bit;
        logic [63:0] value;
        void'($fscanf(fd, "%h %h", active_bit, value));
        model.vreg[0][i/8][i%8] = active_bit[0];
        for (int k = 0; k < sew / 8; k++) begin
          model.vreg[16+(i*sew/8+k)/64][(i*sew/8+k)%64] = value[8*k+:8];
        end
      end

      // Execute and read element 0 of vd
      report = model.step(insn, 0, 0, 0, 2);
      result = '0;
      for (int k = 0; k < acc_bytes; k++) result[8*k+:8] = model.vreg[24][k];
      count++;
      if (report.status != 0 || result !== expected || 8'(model.fflags) !== expected_flags) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display(
              "  insn %08h sew %0d vlmul %0d vl %0d frm %0d vs1 %h: got %h flags %02h status %0d, expected %h flags %02h",
              insn, sew, vlmul, vl, frm_value, vs1, result, model.fflags, report.status, expected,
              expected_flags);
        end
      end
    end
    $fclose(fd);
    $display("ref_directed: %0d reduction vectors, %0d mismatches", count, mismatches);
    check("reduction vectors", count > 0 && mismatches == 0);
  endtask

  // Multiply, divide and fixed point over whole groups with masks, vstart and tails
  task automatic run_int_groups();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    string path;
    int fd;
    int count;
    int mismatches;
    logic [31:0] insn;
    int sew;
    int vlmul;
    int vl;
    int vstart_value;
    int vxrm;
    logic [63:0] rs1;
    int vxsat;
    logic [511:0] value;
    int regs[25];
    bit bad;

    $display("ref_directed: multiply, divide, fixed-point and bit-manipulation group vectors");
    if (!$value$plusargs("int_groups=%s", path)) begin
      $display("FAIL ref_directed: +int_groups=FILE is required");
      failed++;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL ref_directed: cannot open %s", path);
      failed++;
      return;
    end
    regs[0] = 0;
    for (int r = 1; r < 25; r++) regs[r] = r + 7;
    mem = new();
    model = new(mem);
    count = 0;
    mismatches = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h %h", insn, sew, vlmul, vl, vstart_value, vxrm, rs1, vxsat
    ) == 8) begin
      // Set vtype and vl, then the registers, vstart and vxrm
      report = model.step(vsetvli(1, 2, 11'(mk_vtype(sew, 3'(vlmul)))), 64'(vl), 0, 0, 1);
      foreach (regs[k]) begin
        void'($fscanf(fd, "%h", value));
        for (int j = 0; j < 64; j++) model.vreg[regs[k]][j] = value[8*j+:8];
      end
      model.vstart = vstart_value;
      model.vxrm = 2'(vxrm);
      model.vxsat = 0;

      // Execute and compare the destination group
      report = model.step(insn, rs1, 0, 0, 2);
      bad = report.status != 0 || model.vxsat != vxsat[0] || model.vstart != 0;
      for (int r = 8; r < 16; r++) begin
        void'($fscanf(fd, "%h", value));
        for (int j = 0; j < 64; j++) begin
          if (model.vreg[r][j] != value[8*j+:8]) begin
            if (!bad && mismatches < 5) begin
              $display("  insn %08h sew %0d vlmul %0d vl %0d vstart %0d: v%0d byte %0d %02h, expected %02h",
                       insn, sew, vlmul, vl, vstart_value, r, j, model.vreg[r][j], value[8*j+:8]);
            end
            bad = 1;
          end
        end
      end
      count++;
      if (bad) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("  insn %08h sew %0d vlmul %0d vl %0d vstart %0d: status %0d vxsat %0d, expected vxsat %0d",
                   insn, sew, vlmul, vl, vstart_value, report.status, model.vxsat, vxsat);
        end
      end
    end
    $fclose(fd);
    $display("ref_directed: %0d group vectors, %0d mismatches", count, mismatches);
    check("group vectors", count > 0 && mismatches == 0);
  endtask

  // Zvbb and Zvbc legality
  task automatic run_zvb_legality();
    logic [63:0] e8m1;
    logic [63:0] e16m1;
    logic [63:0] e32m1;
    logic [63:0] e64m1;
    logic [63:0] e64m8;
    logic [63:0] vill;
    e8m1  = mk_vtype(8, M1);
    e16m1 = mk_vtype(16, M1);
    e32m1 = mk_vtype(32, M1);
    e64m1 = mk_vtype(64, M1);
    e64m8 = mk_vtype(64, M8);
    vill  = 64'h8000_0000_0000_0000;
    $display("ref_directed: Zvbb and Zvbc legality");

    // Encodings at every SEW
    for (int sew = 8; sew <= 64; sew *= 2) begin
      logic [63:0] vt;
      string tag;
      vt  = mk_vtype(sew, M1);
      tag = $sformatf(" e%0d", sew);
      check_legal({"vandn.vv", tag}, opv(6'b000001, 1, 2, 3, OPIVV, 4), vt, 0, 0, 1);
      check_legal({"vandn.vx", tag}, opv(6'b000001, 1, 2, 3, OPIVX, 4), vt, 0, 0, 1);
      check_legal({"vandn.vi", tag}, opv(6'b000001, 1, 2, 3, OPIVI, 4), vt, 0, 0, 0);
      check_legal({"vbrev8.v", tag}, opv(6'b010010, 1, 2, 8, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vrev8.v", tag}, opv(6'b010010, 1, 2, 9, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vbrev.v", tag}, opv(6'b010010, 1, 2, 10, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vunary0 11", tag}, opv(6'b010010, 1, 2, 11, OPMVV, 4), vt, 0, 0, 0);
      check_legal({"vclz.v", tag}, opv(6'b010010, 1, 2, 12, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vctz.v", tag}, opv(6'b010010, 1, 2, 13, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vcpop.v", tag}, opv(6'b010010, 1, 2, 14, OPMVV, 4), vt, 0, 0, 1);
      check_legal({"vunary0 15", tag}, opv(6'b010010, 1, 2, 15, OPMVV, 4), vt, 0, 0, 0);
      check_legal({"vunary0 .vx", tag}, opv(6'b010010, 1, 2, 12, OPMVX, 4), vt, 0, 0, 0);
      check_legal({"vrol.vv", tag}, opv(6'b010101, 1, 2, 3, OPIVV, 4), vt, 0, 0, 1);
      check_legal({"vrol.vx", tag}, opv(6'b010101, 1, 2, 3, OPIVX, 4), vt, 0, 0, 1);
      check_legal({"vror.vv", tag}, opv(6'b010100, 1, 2, 3, OPIVV, 4), vt, 0, 0, 1);
      check_legal({"vror.vx", tag}, opv(6'b010100, 1, 2, 3, OPIVX, 4), vt, 0, 0, 1);
      check_legal({"vror.vi", tag}, opv(6'b010100, 1, 2, 31, OPIVI, 4), vt, 0, 0, 1);
      check_legal({"vror.vi i5", tag}, opv(6'b010101, 1, 2, 31, OPIVI, 4), vt, 0, 0, 1);
      check_legal({"vwsll.vv", tag}, opv(6'b110101, 1, 2, 3, OPIVV, 4), vt, 0, 0, sew <= 32);
      check_legal({"vwsll.vx", tag}, opv(6'b110101, 1, 2, 3, OPIVX, 4), vt, 0, 0, sew <= 32);
      check_legal({"vwsll.vi", tag}, opv(6'b110101, 1, 2, 3, OPIVI, 4), vt, 0, 0, sew <= 32);
      check_legal({"vclmul.vv", tag}, opv(6'b001100, 1, 2, 3, OPMVV, 4), vt, 0, 0, sew == 64);
      check_legal({"vclmul.vx", tag}, opv(6'b001100, 1, 2, 3, OPMVX, 4), vt, 0, 0, sew == 64);
      check_legal({"vclmulh.vv", tag}, opv(6'b001101, 1, 2, 3, OPMVV, 4), vt, 0, 0, sew == 64);
      check_legal({"vclmulh.vx", tag}, opv(6'b001101, 1, 2, 3, OPMVX, 4), vt, 0, 0, sew == 64);
    end

    // Neighbours that stay reserved
    check_legal("vwadd.wv beside vwsll", opv(6'b110101, 1, 2, 3, OPMVV, 4), e8m1, 0, 0, 1);
    check_legal("OPIVV 010110", opv(6'b010110, 1, 2, 3, OPIVV, 4), e8m1, 0, 0, 0);
    check_legal("OPIVI 110100", opv(6'b110100, 1, 2, 3, OPIVI, 4), e8m1, 0, 0, 0);
    check_legal("vrgather.vi beside vclmul", opv(6'b001100, 1, 2, 3, OPIVI, 4), e64m1, 0, 0, 1);

    // vill, masking, vstart and group alignment as for every integer instruction
    check_legal("vandn.vv vill", opv(6'b000001, 1, 2, 3, OPIVV, 4), vill, 0, 0, 0);
    check_legal("vclmul.vv vill", opv(6'b001100, 1, 2, 3, OPMVV, 4), vill, 0, 0, 0);
    check_legal("vrev8.v v0.t vd=v0", opv(6'b010010, 0, 2, 9, OPMVV, 0), e32m1, 0, 0, 0);
    check_legal("vrev8.v v0.t vd=v1", opv(6'b010010, 0, 2, 9, OPMVV, 1), e32m1, 0, 0, 1);
    check_legal("vror.vi v0.t vd=v0", opv(6'b010101, 0, 2, 1, OPIVI, 0), e32m1, 0, 0, 0);
    check_legal("vclz.v vstart5", opv(6'b010010, 1, 2, 12, OPMVV, 4), e32m1, 5, 0, 1);
    check_legal("vclmul m8 aligned", opv(6'b001100, 1, 16, 24, OPMVV, 8), e64m8, 0, 0, 1);
    check_legal("vclmul m8 odd vs1", opv(6'b001100, 1, 16, 20, OPMVV, 8), e64m8, 0, 0, 0);
    check_legal("vrol m4 odd vd", opv(6'b010101, 1, 8, 12, OPIVV, 2), mk_vtype(16, M4), 0, 0, 0);
    check_legal("vcpop.v mf8", opv(6'b010010, 1, 3, 14, OPMVV, 5), mk_vtype(8, MF8), 0, 0, 1);
    check_legal("vbrev.v vd=vs2", opv(6'b010010, 1, 4, 10, OPMVV, 4), e16m1, 0, 0, 1);

    // vwsll takes the widening rules of vwaddu
    check_legal("vwsll.vv m4", opv(6'b110101, 1, 4, 12, OPIVV, 16), mk_vtype(8, M4), 0, 0, 1);
    check_legal("vwsll.vv m8", opv(6'b110101, 1, 8, 16, OPIVV, 0), mk_vtype(8, M8), 0, 0, 0);
    check_legal("vwsll.vi m8", opv(6'b110101, 1, 8, 1, OPIVI, 16), mk_vtype(16, M8), 0, 0, 0);
    check_legal("vwsll.vv mf8", opv(6'b110101, 1, 2, 3, OPIVV, 4), mk_vtype(8, MF8), 0, 0, 1);
    check_legal("vwsll.vv odd vd", opv(6'b110101, 1, 2, 3, OPIVV, 5), e16m1, 0, 0, 0);
    check_legal("vwsll.vv m2 vd v6", opv(6'b110101, 1, 0, 2, OPIVV, 6), mk_vtype(16, M2), 0, 0,
                0);
    check_legal("vwsll.vv vs2 high", opv(6'b110101, 1, 5, 8, OPIVV, 4), e16m1, 0, 0, 1);
    check_legal("vwsll.vv vs2 low", opv(6'b110101, 1, 4, 8, OPIVV, 4), e16m1, 0, 0, 0);
    check_legal("vwsll.vv vs1 high", opv(6'b110101, 1, 8, 5, OPIVV, 4), e16m1, 0, 0, 1);
    check_legal("vwsll.vv vs1 low", opv(6'b110101, 1, 8, 4, OPIVV, 4), e16m1, 0, 0, 0);
    check_legal("vwsll.vx vs2 high m4", opv(6'b110101, 1, 28, 1, OPIVX, 24), mk_vtype(8, M4), 0,
                0, 1);
    check_legal("vwsll.vv vs1 high m4", opv(6'b110101, 1, 8, 28, OPIVV, 24), mk_vtype(8, M4), 0,
                0, 1);
    check_legal("vwsll.vi vs2 low m4", opv(6'b110101, 1, 24, 1, OPIVI, 24), mk_vtype(8, M4), 0,
                0, 0);
    check_legal("vwsll.vv mf2 overlap", opv(6'b110101, 1, 4, 8, OPIVV, 4), mk_vtype(16, MF2), 0,
                0, 0);
    check_legal("vwsll.vv v0.t vd=v0", opv(6'b110101, 0, 4, 8, OPIVV, 0), e16m1, 0, 0, 0);
    check_legal("vwsll.vv v0.t vd=v2", opv(6'b110101, 0, 4, 8, OPIVV, 2), e16m1, 0, 0, 1);
    check_legal("vwsll.vi vstart3", opv(6'b110101, 1, 4, 8, OPIVI, 2), e16m1, 3, 0, 1);
  endtask

  // BF16 legality and worked cases through step()
  task automatic run_bf16();
    test_mem mem;
    ref_model model;
    ref_report_t report;
    logic [63:0] e16m1;
    logic [31:0] acc;
    bit all_nan;
    e16m1 = mk_vtype(16, M1);
    $display("ref_directed: BF16");

    // BF16 spec, reserved unless SEW is 16
    check_legal("vfwcvtbf16 e16", opv(6'b010010, 1, 2, 13, OPFVV, 4), e16m1, 0, 0, 1);
    check_legal("vfwcvtbf16 e8", opv(6'b010010, 1, 2, 13, OPFVV, 4), mk_vtype(8, M1), 0, 0, 0);
    check_legal("vfwcvtbf16 e32", opv(6'b010010, 1, 2, 13, OPFVV, 4), mk_vtype(32, M1), 0, 0, 0);
    check_legal("vfwcvtbf16 e64", opv(6'b010010, 1, 2, 13, OPFVV, 4), mk_vtype(64, M1), 0, 0, 0);
    check_legal("vfncvtbf16 e8", opv(6'b010010, 1, 4, 29, OPFVV, 2), mk_vtype(8, M1), 0, 0, 0);
    check_legal("vfncvtbf16 e32", opv(6'b010010, 1, 4, 29, OPFVV, 2), mk_vtype(32, M1), 0, 0, 0);
    check_legal("vfncvtbf16 e64", opv(6'b010010, 1, 4, 29, OPFVV, 2), mk_vtype(64, M1), 0, 0, 0);
    check_legal("vfwmaccbf16.vv e8", opv(6'b111011, 1, 2, 3, OPFVV, 4), mk_vtype(8, M1), 0, 0, 0);
    check_legal("vfwmaccbf16.vv e32", opv(6'b111011, 1, 2, 3, OPFVV, 4), mk_vtype(32, M1), 0, 0,
                0);
    check_legal("vfwmaccbf16.vf e64", opv(6'b111011, 1, 2, 10, OPFVF, 4), mk_vtype(64, M1), 0, 0,
                0);
    check_legal("vfwmaccbf16.vf e16", opv(6'b111011, 1, 2, 10, OPFVF, 4), e16m1, 0, 0, 1);

    // V spec 5.2 and 13, widening and narrowing shapes of the FP16 forms
    check_legal("vfwcvtbf16 m8", opv(6'b010010, 1, 8, 13, OPFVV, 16), mk_vtype(16, M8), 0, 0, 0);
    check_legal("vfwcvtbf16 m4 v8", opv(6'b010010, 1, 4, 13, OPFVV, 8), mk_vtype(16, M4), 0, 0, 1);
    check_legal("vfwcvtbf16 m4 v4", opv(6'b010010, 1, 16, 13, OPFVV, 4), mk_vtype(16, M4), 0, 0,
                0);
    check_legal("vfwcvtbf16 mf4", opv(6'b010010, 1, 2, 13, OPFVV, 4), mk_vtype(16, 3'b110), 0, 0, 1);
    check_legal("vfwcvtbf16 v2,v3", opv(6'b010010, 1, 3, 13, OPFVV, 2), e16m1, 0, 0, 1);
    check_legal("vfwcvtbf16 v2,v2", opv(6'b010010, 1, 2, 13, OPFVV, 2), e16m1, 0, 0, 0);
    check_legal("vfwcvtbf16 v0.t vd=v0", opv(6'b010010, 0, 2, 13, OPFVV, 0), e16m1, 0, 0, 0);
    check_legal("vfwcvtbf16 frm5", opv(6'b010010, 1, 2, 13, OPFVV, 4), e16m1, 0, 5, 1);
    check_legal("vfwcvtbf16 vstart3", opv(6'b010010, 1, 2, 13, OPFVV, 4), e16m1, 3, 0, 1);
    check_legal("vfncvtbf16 m1", opv(6'b010010, 1, 4, 29, OPFVV, 2), e16m1, 0, 0, 1);
    check_legal("vfncvtbf16 odd vs2", opv(6'b010010, 1, 3, 29, OPFVV, 2), e16m1, 0, 0, 0);
    check_legal("vfncvtbf16 v4,v4", opv(6'b010010, 1, 4, 29, OPFVV, 4), e16m1, 0, 0, 1);
    check_legal("vfncvtbf16 v5,v4", opv(6'b010010, 1, 4, 29, OPFVV, 5), e16m1, 0, 0, 0);
    check_legal("vfncvtbf16 frm5", opv(6'b010010, 1, 4, 29, OPFVV, 2), e16m1, 0, 5, 0);
    check_legal("vfncvtbf16 m8", opv(6'b010010, 1, 16, 29, OPFVV, 8), mk_vtype(16, M8), 0, 0, 0);
    check_legal("vfwmaccbf16.vv v8,v1,v9", opv(6'b111011, 1, 9, 1, OPFVV, 8), e16m1, 0, 0, 1);
    check_legal("vfwmaccbf16.vv v8,v8,v9", opv(6'b111011, 1, 9, 8, OPFVV, 8), e16m1, 0, 0, 0);
    check_legal("vfwmaccbf16.vv odd vd", opv(6'b111011, 1, 2, 3, OPFVV, 5), e16m1, 0, 0, 0);
    check_legal("vfwmaccbf16.vv m8", opv(6'b111011, 1, 8, 16, OPFVV, 0), mk_vtype(16, M8), 0, 0,
                0);
    check_legal("vfwmaccbf16.vf frm7", opv(6'b111011, 1, 2, 10, OPFVF, 4), e16m1, 0, 7, 0);
    check_legal("vfwmaccbf16.vf v0.t vd=v0", opv(6'b111011, 0, 2, 10, OPFVF, 0), e16m1, 0, 0, 0);

    // Design review DR-15, an improperly boxed scalar becomes 0x7FC0 with no flags
    mem   = new();
    model = new(mem);
    report = model.step(vsetvli(1, 2, 11'(e16m1)), 32, 0, 0, 1);
    for (int i = 0; i < 32; i++) {model.vreg[4][2*i+1], model.vreg[4][2*i]} = 16'h3f80;
    model.vreg[8] = '{default: 8'h00};
    model.vreg[9] = '{default: 8'h00};
    model.fflags = '0;
    report = model.step(opv(6'b111011, 1, 4, 10, OPFVF, 8), 0, 0, 64'hffff_ffff_3f80_0000, 2);
    all_nan = 1;
    for (int i = 0; i < 32; i++) begin
      acc = {model.vreg[8+i/16][4*(i%16)+3], model.vreg[8+i/16][4*(i%16)+2],
             model.vreg[8+i/16][4*(i%16)+1], model.vreg[8+i/16][4*(i%16)]};
      if (acc != 32'h7fc0_0000) all_nan = 0;
    end
    check("vfwmaccbf16.vf unboxed", report.status == 0 && all_nan && model.fflags == 0);

    // Boxed scalar 2.0 times 1.0 plus 0
    model.vreg[8] = '{default: 8'h00};
    report = model.step(opv(6'b111011, 1, 4, 10, OPFVF, 8), 0, 0, 64'hffff_ffff_ffff_4000, 3);
    check("vfwmaccbf16.vf boxed",
          {model.vreg[8][3], model.vreg[8][2], model.vreg[8][1], model.vreg[8][0]} == 32'h4000_0000);

    // Widening keeps subnormals and quiets a signaling NaN with invalid
    {model.vreg[2][1], model.vreg[2][0]} = 16'h8001;
    {model.vreg[2][3], model.vreg[2][2]} = 16'h7f81;
    model.fflags = '0;
    report = model.step(opv(6'b010010, 1, 2, 13, OPFVV, 4), 0, 0, 0, 4);
    check("vfwcvtbf16 subnormal",
          {model.vreg[4][3], model.vreg[4][2], model.vreg[4][1], model.vreg[4][0]} == 32'h8001_0000);
    check("vfwcvtbf16 sNaN",
          {model.vreg[4][7], model.vreg[4][6], model.vreg[4][5], model.vreg[4][4]} == 32'h7fc0_0000
          && model.fflags == 5'b10000);

    // Narrowing a tie at the largest finite value overflows to infinity, or stays finite by RTZ
    {model.vreg[6][3], model.vreg[6][2], model.vreg[6][1], model.vreg[6][0]} = 32'h7f7f_8000;
    model.fflags = '0;
    report = model.step(opv(6'b010010, 1, 6, 29, OPFVV, 10), 0, 0, 0, 5);
    check("vfncvtbf16 RNE overflow",
          {model.vreg[10][1], model.vreg[10][0]} == 16'h7f80 && model.fflags == 5'b00101);
    model.frm = 3'(RM_RTZ);
    model.fflags = '0;
    report = model.step(opv(6'b010010, 1, 6, 29, OPFVV, 10), 0, 0, 0, 6);
    check("vfncvtbf16 RTZ overflow",
          {model.vreg[10][1], model.vreg[10][0]} == 16'h7f7f && model.fflags == 5'b00001);
  endtask

  task automatic run();
    passed = 0;
    failed = 0;
    run_legality();
    run_vsetvl();
    run_smoke();
    run_examples();
    run_bf16();
    run_zvb_legality();
    run_int_vectors();
    run_red_vectors();
    run_int_groups();
    run_random(20000);
  endtask

endmodule

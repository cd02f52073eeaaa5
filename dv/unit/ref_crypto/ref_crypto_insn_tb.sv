// Crypto instruction legality and execution

module ref_crypto_insn_tb;

  import spw_if_pkg::*;
  import spw_ref_crypto_pkg::*;

  localparam logic [63:0] VILL = 64'h8000_0000_0000_0000;

  int passed;
  int failed;

  function automatic logic [63:0] vt(input int sew, input int lmul_log2);
    logic [63:0] vtype;
    vtype = '0;
    vtype[5:3] = (sew == 8) ? 3'd0 : (sew == 16) ? 3'd1 : (sew == 32) ? 3'd2 : 3'd3;
    vtype[2:0] = 3'(lmul_log2);
    return vtype;
  endfunction

  function automatic logic [31:0] word(input logic [5:0] funct6, input int vd, input int vs2,
                                       input int vs1);
    return {funct6, 1'b1, 5'(vs2), 5'(vs1), 3'b010, 5'(vd), 7'b1110111};
  endfunction

  function automatic void check_legal(input string name, input logic [31:0] insn,
                                      input logic [63:0] vtype, input int unsigned vl,
                                      input int unsigned vstart, input bit expected);
    if (crypto_legal(insn, vtype, vl, vstart) == expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL legality %s: %08h gives %0d, expected %0d", name, insn, !expected,
               expected);
    end
  endfunction

  // Reserved cases of the element-group instructions
  function automatic void legality();
    logic [31:0] insn;
    logic [63:0] e32m1, e32m2, e32m4, e32m8, e64m1, e64m2;
    logic [5:0] unused_funct6[5];
    int other_sew[3];
    unused_funct6 = '{6'b100011, 6'b100100, 6'b100111, 6'b000000, 6'b111111};
    other_sew = '{8, 16, 64};
    e32m1 = vt(32, 0);
    e32m2 = vt(32, 1);
    e32m4 = vt(32, 2);
    e32m8 = vt(32, 3);
    e64m1 = vt(64, 0);
    e64m2 = vt(64, 1);

    // Scalar element group of one register at every LMUL
    check_legal("vaesem.vs v16, v1 at m4", word(6'b101001, 16, 1, 2), e32m4, 64, 0, 1);
    check_legal("vaesem.vs v16, v1 at m8", word(6'b101001, 16, 1, 2), e32m8, 128, 0, 1);
    check_legal("vaesem.vs v8, v6 at m4", word(6'b101001, 8, 6, 2), e32m4, 64, 0, 1);
    check_legal("vaesem.vs v8, v11 at m4", word(6'b101001, 8, 11, 2), e32m4, 64, 0, 0);
    check_legal("vaesdf.vs v8, v8 at m1", word(6'b101001, 8, 8, 1), e32m1, 16, 0, 0);
    check_legal("vaesz.vs v8, v11 at m4", word(6'b101001, 8, 11, 7), e32m4, 64, 0, 0);
    check_legal("vaesz.vs v8, v12 at m4", word(6'b101001, 8, 12, 7), e32m4, 64, 0, 1);
    check_legal("vsm4r.vs v4, v5 at m2", word(6'b101001, 4, 5, 16), e32m2, 32, 0, 0);
    check_legal("vsm4r.vs v4, v3 at m2", word(6'b101001, 4, 3, 16), e32m2, 32, 0, 1);

    // Vector-vector forms and alignment
    check_legal("vaesem.vv v8, v8", word(6'b101000, 8, 8, 2), e32m1, 16, 0, 1);
    check_legal("vsm4r.vv v8, v8", word(6'b101000, 8, 8, 16), e32m1, 16, 0, 1);
    check_legal("vgmul.vv v8, v8", word(6'b101000, 8, 8, 17), e32m1, 16, 0, 1);
    check_legal("vghsh.vv v8, v8, v8", word(6'b101100, 8, 8, 8), e32m1, 16, 0, 1);
    check_legal("vaesem.vv v8, v10 at m4", word(6'b101000, 8, 10, 2), e32m4, 64, 0, 0);
    check_legal("vaesem.vv v9, v12 at m4", word(6'b101000, 9, 12, 2), e32m4, 64, 0, 0);
    check_legal("vghsh.vv v8, v12, v2 at m4", word(6'b101100, 8, 12, 2), e32m4, 64, 0, 0);
    check_legal("vghsh.vv v8, v12, v4 at m4", word(6'b101100, 8, 12, 4), e32m4, 64, 0, 1);
    check_legal("vaeskf1.vi v9, v3 at m1", word(6'b100010, 9, 3, 1), e32m1, 16, 0, 1);
    check_legal("vaeskf1.vi v8, v3 at m2", word(6'b100010, 8, 3, 1), e32m2, 32, 0, 0);

    // Encodings outside the instruction set
    insn = word(6'b101000, 8, 4, 2);
    insn[25] = 1'b0;
    check_legal("vaesem.vv with vm = 0", insn, e32m1, 16, 0, 0);
    insn = word(6'b101001, 8, 4, 7);
    insn[25] = 1'b0;
    check_legal("vaesz.vs with vm = 0", insn, e32m1, 16, 0, 0);
    insn = word(6'b101000, 8, 4, 2);
    insn[14:12] = 3'b000;
    check_legal("vaesem.vv with funct3 OPIVV", insn, e32m1, 16, 0, 0);
    insn[14:12] = 3'b110;
    check_legal("vaesem.vv with funct3 OPMVX", insn, e32m1, 16, 0, 0);
    insn = word(6'b101000, 8, 4, 2);
    insn[6:0] = 7'b1010111;
    check_legal("vaesem.vv under OP-V", insn, e32m1, 16, 0, 0);
    foreach (unused_funct6[index]) begin
      check_legal($sformatf("funct6 %06b", unused_funct6[index]),
                  word(unused_funct6[index], 8, 4, 2), e32m1, 16, 0, 0);
    end
    for (int vs1 = 0; vs1 < 32; vs1++) begin
      check_legal($sformatf("VAES.vv vs1 %05b", vs1), word(6'b101000, 8, 4, vs1), e32m1, 16, 0,
                  vs1 inside {0, 1, 2, 3, 16, 17});
      check_legal($sformatf("VAES.vs vs1 %05b", vs1), word(6'b101001, 8, 4, vs1), e32m1, 16, 0,
                  vs1 inside {0, 1, 2, 3, 7, 16});
    end

    // SEW
    foreach (other_sew[index]) begin
      int sew;
      sew = other_sew[index];
      check_legal($sformatf("vaesem.vv at e%0d", sew), word(6'b101000, 8, 4, 2), vt(sew, 1), 8,
                  0, 0);
      check_legal($sformatf("vghsh.vv at e%0d", sew), word(6'b101100, 8, 4, 2), vt(sew, 1), 8,
                  0, 0);
      check_legal($sformatf("vsm4k.vi at e%0d", sew), word(6'b100001, 8, 4, 2), vt(sew, 1), 8,
                  0, 0);
      check_legal($sformatf("vsm3me.vv at e%0d", sew), word(6'b100000, 8, 4, 2), vt(sew, 1), 8,
                  0, 0);
      check_legal($sformatf("vsha2ms.vv at e%0d", sew), word(6'b101101, 8, 4, 2), vt(sew, 1), 8,
                  0, sew == 64);
    end
    check_legal("vill", word(6'b101000, 8, 4, 2), VILL | e32m1, 16, 0, 0);

    // SHA-2 and SM3 overlaps
    check_legal("vsha2cl.vv v4, v5, v6", word(6'b101111, 4, 5, 6), e32m1, 4, 0, 1);
    check_legal("vsha2cl.vv v4, v4, v6", word(6'b101111, 4, 4, 6), e32m1, 4, 0, 0);
    check_legal("vsha2ch.vv v4, v5, v4", word(6'b101110, 4, 5, 4), e32m1, 4, 0, 0);
    check_legal("vsha2ms.vv v4, v6, v8 at e64 m2", word(6'b101101, 4, 6, 8), e64m2, 8, 0, 1);
    check_legal("vsha2ms.vv v4, v6, v4 at e64 m2", word(6'b101101, 4, 6, 4), e64m2, 8, 0, 0);
    check_legal("vsha2ch.vv v4, v5, v8 at e64 m2", word(6'b101110, 4, 5, 8), e64m2, 8, 0, 0);
    check_legal("vsha2ch.vv v4, v5, v6 at e64 m1", word(6'b101110, 4, 5, 6), e64m1, 4, 0, 1);
    check_legal("vsm3me.vv v4, v4, v6", word(6'b100000, 4, 4, 6), e32m1, 8, 0, 0);
    check_legal("vsm3me.vv v4, v6, v4", word(6'b100000, 4, 6, 4), e32m1, 8, 0, 1);
    check_legal("vsm3c.vi v4, v4", word(6'b101011, 4, 4, 3), e32m1, 8, 0, 0);
    check_legal("vsm3c.vi v4, v6 at m2", word(6'b101011, 4, 6, 3), e32m2, 16, 0, 1);
    check_legal("vsm3c.vi v4, v5 at m2", word(6'b101011, 4, 5, 3), e32m2, 16, 0, 0);

    // vl and vstart in whole element groups
    check_legal("vaesem.vv vl 6", word(6'b101000, 8, 4, 2), e32m1, 6, 0, 0);
    check_legal("vaesem.vv vl 0", word(6'b101000, 8, 4, 2), e32m1, 0, 0, 1);
    check_legal("vaesem.vv vstart 2", word(6'b101000, 8, 4, 2), e32m1, 8, 2, 0);
    check_legal("vaesem.vv vstart 4", word(6'b101000, 8, 4, 2), e32m1, 8, 4, 1);
    check_legal("vaesem.vv vstart 12 past vl 8", word(6'b101000, 8, 4, 2), e32m1, 8, 12, 1);
    check_legal("vsm3c.vi vl 4", word(6'b101011, 8, 4, 1), e32m1, 4, 0, 0);
    check_legal("vsm3c.vi vl 12", word(6'b101011, 8, 4, 1), e32m1, 12, 0, 0);
    check_legal("vsm3c.vi vl 16", word(6'b101011, 8, 4, 1), e32m1, 16, 0, 1);
    check_legal("vsm3me.vv vstart 4", word(6'b100000, 8, 4, 2), e32m1, 16, 4, 0);
    check_legal("vsm3me.vv vstart 8", word(6'b100000, 8, 4, 2), e32m1, 16, 8, 1);
    check_legal("vsha2ms.vv vl 6 at e64", word(6'b101101, 8, 4, 2), e64m1, 6, 0, 0);

    // Fractional LMUL still holds a whole group at VLEN 512
    check_legal("vaesem.vv at e32 mf2", word(6'b101000, 9, 3, 2), vt(32, -1), 8, 0, 1);
    check_legal("vsm3c.vi at e32 mf2", word(6'b101011, 9, 3, 2), vt(32, -1), 8, 0, 1);

    // Round numbers are never reserved
    for (int uimm = 0; uimm < 32; uimm++) begin
      check_legal($sformatf("vaeskf2.vi uimm %0d", uimm), word(6'b101010, 8, 4, uimm), e32m1,
                  16, 0, 1);
    end
  endfunction

  // Expected register file, computed element group by element group from the source copy
  function automatic void expect_groups(input crypto_vrf_t source, input xlane_op_e op,
                                        input int sew, input int vd, input int vs2, input int vs1,
                                        input logic [4:0] uimm, input bit scalar,
                                        input int first, input int last,
                                        output crypto_vrf_t expected);
    int bytes;
    crypto_eg_t operand[3];
    int registers[3];
    int position;
    expected = source;
    bytes = (op inside {XLN_SM3ME, XLN_SM3C}) ? 32 : 4 * sew / 8;
    registers = '{vd, vs2, vs1};
    for (int group = first; group < last; group++) begin
      foreach (operand[which]) begin
        operand[which] = '0;
        for (int k = 0; k < bytes; k++) begin
          position = ((which == 1 && scalar) ? 0 : group * bytes) + k;
          operand[which][8*k+:8] = source[registers[which]+position/64][position%64];
        end
      end
      operand[0] = crypto_eg(op, sew, operand[0], operand[1], operand[2], uimm);
      for (int k = 0; k < bytes; k++) begin
        position = group * bytes + k;
        expected[vd+position/64][position%64] = operand[0][8*k+:8];
      end
    end
  endfunction

  function automatic void check_exec(input string name, input logic [31:0] insn,
                                     input logic [63:0] vtype, input int unsigned vl,
                                     input int unsigned vstart, input xlane_op_e op,
                                     input int sew, input int first, input int last);
    crypto_vrf_t registers;
    crypto_vrf_t expected;
    int unsigned current_vstart;
    crypto_dec_t d;
    foreach (registers[r, j]) registers[r][j] = 8'($urandom);
    d = crypto_decode(insn);
    if (d.op != op) begin
      failed++;
      $display("FAIL execution %s: decoded as %s", name, d.op.name());
      return;
    end
    expect_groups(registers, op, sew, int'(d.vd), int'(d.vs2), int'(d.vs1), d.uimm, d.scalar,
                  first, last, expected);
    current_vstart = vstart;
    if (!crypto_step(insn, vtype, vl, current_vstart, registers)) begin
      failed++;
      $display("FAIL execution %s: illegal", name);
      return;
    end
    if (registers != expected || current_vstart != 0) begin
      failed++;
      $display("FAIL execution %s: register file or vstart differs", name);
      return;
    end
    passed++;
  endfunction

  // Whole instructions on random register files
  function automatic void execution();
    crypto_vrf_t registers;
    crypto_vrf_t original;
    int unsigned vstart;
    check_exec("vaesem.vv v8, v16 at m2, vstart 8, vl 28", word(6'b101000, 8, 16, 2), vt(32, 1),
               28, 8, XLN_AESEM_VV, 32, 2, 7);
    check_exec("vaesem.vs v16, v1 at m8", word(6'b101001, 16, 1, 2), vt(32, 3), 128, 0,
               XLN_AESEM_VS, 32, 0, 32);
    check_exec("vaesdm.vs v24, v2 at m8, vstart 64", word(6'b101001, 24, 2, 0), vt(32, 3), 128,
               64, XLN_AESDM_VS, 32, 16, 32);
    check_exec("vaesz.vs v4, v0 at m4, vl 20", word(6'b101001, 4, 0, 7), vt(32, 2), 20, 0,
               XLN_AESZ_VS, 32, 0, 5);
    check_exec("vaesef.vv v8, v8 at m1", word(6'b101000, 8, 8, 3), vt(32, 0), 16, 0,
               XLN_AESEF_VV, 32, 0, 4);
    check_exec("vaeskf2.vi v8, v12, 17 at m4", word(6'b101010, 8, 12, 17), vt(32, 2), 64, 0,
               XLN_AESKF2, 32, 0, 16);
    check_exec("vsha2ch.vv v4, v6, v8 at e64 m2", word(6'b101110, 4, 6, 8), vt(64, 1), 16, 0,
               XLN_SHA2CH, 64, 0, 4);
    check_exec("vsha2ms.vv v16, v24, v8 at e32 m8, vstart 12", word(6'b101101, 16, 24, 8),
               vt(32, 3), 100, 12, XLN_SHA2MS, 32, 3, 25);
    check_exec("vsm3c.vi v8, v12, 31 at m4, vstart 8, vl 24", word(6'b101011, 8, 12, 31),
               vt(32, 2), 24, 8, XLN_SM3C, 32, 1, 3);
    check_exec("vsm3me.vv v8, v16, v8 at m8", word(6'b100000, 8, 16, 8), vt(32, 3), 128, 0,
               XLN_SM3ME, 32, 0, 16);
    check_exec("vghsh.vv v2, v2, v2", word(6'b101100, 2, 2, 2), vt(32, 0), 16, 0, XLN_GHSH, 32,
               0, 4);
    check_exec("vgmul.vv v6, v7 at mf2", word(6'b101000, 6, 7, 17), vt(32, -1), 8, 0, XLN_GMUL,
               32, 0, 2);
    check_exec("vsm4k.vi v8, v16, 7 at m8", word(6'b100001, 8, 16, 7), vt(32, 3), 128, 0,
               XLN_SM4K, 32, 0, 32);
    check_exec("vsm4r.vs v8, v31 at m8, vstart 124", word(6'b101001, 8, 31, 16), vt(32, 3), 128,
               124, XLN_SM4R_VS, 32, 31, 32);
    check_exec("vaesem.vv at vl 0", word(6'b101000, 8, 16, 2), vt(32, 0), 0, 0, XLN_AESEM_VV, 32,
               0, 0);
    check_exec("vaesem.vv at vstart 8 past vl 4", word(6'b101000, 8, 16, 2), vt(32, 0), 4, 8,
               XLN_AESEM_VV, 32, 0, 0);

    // An illegal instruction changes nothing
    foreach (registers[r, j]) registers[r][j] = 8'($urandom);
    original = registers;
    vstart = 4;
    if (crypto_step(word(6'b101001, 8, 9, 2), vt(32, 2), 64, vstart, registers) ||
        registers != original || vstart != 4) begin
      failed++;
      $display("FAIL execution of an illegal vaesem.vs changed state");
    end else begin
      passed++;
    end
  endfunction

  task automatic run();
    passed = 0;
    failed = 0;
    $display("ref_crypto: legality and whole-instruction cases");
    legality();
    execution();
    $display("ref_crypto: legality and execution %0d passed, %0d failed", passed, failed);
  endtask

endmodule

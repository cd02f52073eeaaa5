// Zvbb and Zvbc top-level tests, included in tb_top

  localparam logic [5:0] Funct6Vandn = 6'b000001;
  localparam logic [5:0] Funct6Vror = 6'b010100;
  localparam logic [5:0] Funct6Vrol = 6'b010101;
  localparam logic [5:0] Funct6Vwsll = 6'b110101;
  localparam logic [5:0] Funct6Vclmul = 6'b001100;
  localparam logic [5:0] Funct6Vclmulh = 6'b001101;
  localparam logic [5:0] Funct6Vxunary0 = 6'b010010;

  // Pages of the Zvbb tests inside the data area, and a result area of their own
  localparam longint unsigned ZvbPage = DataBase;
  localparam longint unsigned ZvbAmountPage = DataBase + 4 * 4096;
  localparam longint unsigned ZvbMaskPage = DataBase + 5 * 4096;
  localparam longint unsigned ZvbFaultPage = DataBase + 8 * 4096;
  localparam longint unsigned ZvbResultBase = 64'h0000_0000_5000_0000;

  string zvb_binary[6] = '{"vandn", "vrol", "vror", "vwsll", "vclmul", "vclmulh"};
  string zvb_unary[6] = '{"vbrev", "vbrev8", "vrev8", "vclz", "vctz", "vcpop.v"};

  // Instruction builders
  function automatic tb_insn_t zvb_unary_op(string name, int unsigned vd, int unsigned vs2,
                                            bit masked = 1'b0);
    logic [4:0] code;
    string mnemonic;
    string mask_text;
    case (name)
      "vbrev8": code = 5'b01000;
      "vrev8": code = 5'b01001;
      "vbrev": code = 5'b01010;
      "vclz": code = 5'b01100;
      "vctz": code = 5'b01101;
      default: code = 5'b01110;
    endcase

    // Keep the texts in string variables, because a conditional of two literals pads the shorter
    mnemonic = (name == "vcpop.v") ? name : {name, ".v"};
    mask_text = "";
    if (masked) mask_text = ", v0.t";
    return make(enc_opv(Funct6Vxunary0, !masked, vs2, code, OpMvv, vd), 0, 0, 0,
                $sformatf("%s v%0d, v%0d%s", mnemonic, vd, vs2, mask_text));
  endfunction

  // Binary form by base name and form ("vv", "vx" or "vi"), src1 as vs1, rs1 or the immediate
  function automatic tb_insn_t zvb_op(string name, string form, int unsigned vd,
                                      int unsigned vs2, longint src1, bit masked = 1'b0);
    logic [5:0] funct6;
    logic [2:0] funct3;
    bit opm;
    int unsigned field1;
    logic [63:0] rs1;
    string mask_text;
    opm = 1'b0;
    case (name)
      "vandn": funct6 = Funct6Vandn;
      "vrol": funct6 = Funct6Vrol;
      "vror": funct6 = Funct6Vror;
      "vwsll": funct6 = Funct6Vwsll;
      "vclmul": begin
        funct6 = Funct6Vclmul;
        opm = 1'b1;
      end
      default: begin
        funct6 = Funct6Vclmulh;
        opm = 1'b1;
      end
    endcase
    rs1 = 0;
    case (form)
      "vx": begin
        funct3 = opm ? OpMvx : OpIvx;
        field1 = XRs1;
        rs1 = src1;
      end
      "vi": begin
        funct3 = OpIvi;
        field1 = src1 & 32'h1f;

        // vror.vi keeps bit 5 of its immediate in funct6 bit 0
        if (name == "vror") funct6[0] = src1[5];
      end
      default: begin
        funct3 = opm ? OpMvv : OpIvv;
        field1 = src1;
      end
    endcase
    mask_text = "";
    if (masked) mask_text = ", v0.t";
    return make(enc_opv(funct6, !masked, vs2, field1, funct3, vd), rs1, 0, 0,
                $sformatf("%s.%s v%0d, v%0d, %0h%s", name, form, vd, vs2, src1, mask_text));
  endfunction

  // Forms of one binary instruction
  function automatic int unsigned zvb_form_count(string name);
    if (name == "vror" || name == "vwsll") return 3;
    return 2;
  endfunction

  function automatic string zvb_form(int unsigned index);
    case (index)
      0: return "vv";
      1: return "vx";
      default: return "vi";
    endcase
  endfunction

  // Element values that matter to bit operations
  function automatic logic [63:0] zvb_edge();
    case (gen.rnd(12))
      0: return 64'h0;
      1: return '1;
      2: return 64'h1 << gen.rnd(64);
      3: return ~(64'h1 << gen.rnd(64));
      4: return 64'h8000_0000_0000_0000;
      5: return 64'h0000_0000_0000_0001;
      6: return 64'h0101_0101_0101_0101;
      7: return 64'h8080_8080_8080_8080;
      8: return 64'hffff_ffff_ffff_ffff >> gen.rnd(64);
      9: return 64'hffff_ffff_ffff_ffff << gen.rnd(64);
      default: return gen.rnd64();
    endcase
  endfunction

  function automatic void preload_dword(longint unsigned vaddr, logic [63:0] value);
    for (int b = 0; b < 8; b++) preload(vaddr + b, value[b*8+:8]);
  endfunction

  // Fill the data pages, the shift amount page and the mask page
  function automatic void preload_zvb_pages();
    for (int i = 0; i < 4 * 512; i++) begin
      preload_dword(ZvbPage + 8 * i, gen.coin(50) ? zvb_edge() : gen.rnd64());
    end
    for (int i = 0; i < 4096; i++) begin
      preload(ZvbAmountPage + i, gen.coin(60) ? 8'(gen.rnd(130)) : 8'(gen.rnd(256)));
    end
    for (int i = 0; i < 4096; i++) preload(ZvbMaskPage + i, 8'(gen.rnd(256)));
  endfunction

  // Shift and rotate amounts at and past SEW
  function automatic longint zvb_amount(int unsigned sew);
    case (gen.rnd(10))
      0: return sew - 1;
      1: return sew;
      2: return sew + 1;
      3: return 2 * sew - 1;
      4: return 2 * sew;
      5: return 63;
      6: return 64;
      7: return -1;
      8: return gen.rnd64();
      default: return gen.rnd(2 * sew + 2);
    endcase
  endfunction

  // Store a result group to the next slot of the result area
  int unsigned zvb_slot = 0;

  function automatic tb_insn_t zvb_store(int unsigned eew, int unsigned vs3);
    longint unsigned base;
    base = ZvbResultBase + zvb_slot * 1024;
    zvb_slot++;
    return vse(eew, vs3, base);
  endfunction

  // Load the operand groups and the mask at one shape
  function automatic void zvb_load_operands(ref tb_program_t stream, input int unsigned sew,
                                            input int unsigned offset);
    stream.push_back(vle(sew, 16, ZvbPage + offset));
    stream.push_back(vle(sew, 24, ZvbPage + 4096 + offset));
    stream.push_back(vlm(0, ZvbMaskPage + offset / 8));
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  // Every instruction and form at LMUL 1 to 8, masked and unmasked, with a tail
  task automatic test_zvbb_shapes();
    tb_program_t stream;
    $display("  every Zvbb and Zvbc form at SEW 8 to 64 and LMUL 1 to 8, masked and unmasked");
    preload_zvb_pages();
    zvb_slot = 0;
    add_prologue(stream);
    for (int sew = 8; sew <= 64; sew *= 2) begin
      for (int lmul = 0; lmul <= 3; lmul++) begin
        int unsigned vlmax;
        vlmax = gen.vlmax_of(sew, lmul);
        stream.push_back(gen.set_vtype(vlmax - 1 - gen.rnd(vlmax / 4), sew, lmul));
        zvb_load_operands(stream, sew, lmul * 512);
        stream.push_back(vle(sew, 8, ZvbPage + 2 * 4096 + lmul * 512));

        // Unary forms
        foreach (zvb_unary[k]) begin
          stream.push_back(zvb_unary_op(zvb_unary[k], 8, 16));
          stream.push_back(zvb_store(sew, 8));
          stream.push_back(zvb_unary_op(zvb_unary[k], 8, 24, 1'b1));
          stream.push_back(zvb_store(sew, 8));
        end

        // Binary forms, the carry-less products only at SEW 64 and vwsll only up to LMUL 4
        foreach (zvb_binary[k]) begin
          string name;
          name = zvb_binary[k];
          if (name inside {"vclmul", "vclmulh"} && sew != 64) continue;
          if (name == "vwsll" && (sew == 64 || lmul == 3)) continue;
          for (int f = 0; f < zvb_form_count(name); f++) begin
            longint src1;
            src1 = (f == 0) ? 24 : (f == 1) ? zvb_amount(sew) : gen.rnd(64);
            if (name == "vwsll") begin
              stream.push_back(zvb_op(name, zvb_form(f), 8, 16, src1));
              stream.push_back(zvb_store(2 * sew, 8));
              stream.push_back(zvb_op(name, zvb_form(f), 8, 24, (f == 0) ? 16 : src1, 1'b1));
              stream.push_back(zvb_store(2 * sew, 8));
            end else begin
              stream.push_back(zvb_op(name, zvb_form(f), 8, 16, src1));
              stream.push_back(zvb_store(sew, 8));
              stream.push_back(zvb_op(name, zvb_form(f), 8, 24, (f == 0) ? 16 : src1, 1'b1));
              stream.push_back(zvb_store(sew, 8));
            end
          end
        end
      end
      add_dump(stream);
    end
    run_program(stream);
  endtask

  // Fractional LMUL, where vwsll widens into one register or part of one
  task automatic test_zvbb_fractional();
    tb_program_t stream;
    $display("  Zvbb forms at fractional LMUL, vwsll from mf8 to mf2");
    preload_zvb_pages();
    zvb_slot = 0;
    add_prologue(stream);
    for (int sew = 8; sew <= 32; sew *= 2) begin
      for (int lmul = -3; lmul < 0; lmul++) begin
        if (sew > (64 >> -lmul)) continue;
        stream.push_back(gen.set_vtype(gen.vlmax_of(sew, lmul), sew, lmul));
        stream.push_back(vle(sew, 16, ZvbPage + 64 * (lmul + 3)));
        stream.push_back(vle(sew, 17, ZvbAmountPage + 64 * (lmul + 3)));
        stream.push_back(vlm(0, ZvbMaskPage + 8 * (lmul + 3)));
        foreach (zvb_unary[k]) stream.push_back(zvb_unary_op(zvb_unary[k], 2 + k, 16, k % 2 == 1));
        stream.push_back(zvb_op("vandn", "vv", 10, 16, 17));
        stream.push_back(zvb_op("vrol", "vv", 11, 16, 17, 1'b1));
        stream.push_back(zvb_op("vror", "vi", 12, 16, 33 + lmul));
        stream.push_back(zvb_op("vwsll", "vv", 13, 16, 17));
        stream.push_back(zvb_op("vwsll", "vx", 14, 16, zvb_amount(sew), 1'b1));
        stream.push_back(zvb_op("vwsll", "vi", 15, 16, gen.rnd(32)));
        add_dump(stream);
      end
    end
    run_program(stream);
  endtask

  // Rotate and shift amounts at and past SEW and 2*SEW, vror.vi with immediate bit 5 set
  task automatic test_zvbb_amounts();
    tb_program_t stream;
    $display("  vrol, vror and vwsll amounts at and past SEW, every vror.vi immediate");
    preload_zvb_pages();
    zvb_slot = 0;
    add_prologue(stream);
    for (int sew = 8; sew <= 64; sew *= 2) begin
      longint amounts[8];
      amounts = '{sew - 1, sew, sew + 1, 2 * sew - 1, 2 * sew, 63, 64, -1};
      stream.push_back(gen.set_vtype(gen.vlmax_of(sew, 1), sew, 1));
      stream.push_back(vle(sew, 16, ZvbPage + 256 * (sew / 8)));
      stream.push_back(vle(sew, 18, ZvbAmountPage + 256 * (sew / 8)));
      stream.push_back(vlm(0, ZvbMaskPage + 64 * (sew / 8)));
      foreach (amounts[a]) begin
        stream.push_back(zvb_op("vrol", "vx", 8, 16, amounts[a]));
        stream.push_back(zvb_op("vror", "vx", 10, 16, amounts[a], a % 2 == 1));
        stream.push_back(zvb_store(sew, 8));
        stream.push_back(zvb_store(sew, 10));
      end
      stream.push_back(zvb_op("vrol", "vv", 8, 16, 18));
      stream.push_back(zvb_op("vror", "vv", 10, 16, 18, 1'b1));
      stream.push_back(zvb_store(sew, 8));
      stream.push_back(zvb_store(sew, 10));
      for (int imm = 0; imm < 64; imm++) begin
        stream.push_back(zvb_op("vror", "vi", 2 * (imm % 4) + 4, 16, imm, imm % 3 == 0));
        if (imm % 4 == 3) add_dump(stream);
      end

      // Widening shifts at the same amounts
      if (sew <= 32) begin
        stream.push_back(gen.set_vtype(gen.vlmax_of(sew, 0), sew, 0));
        foreach (amounts[a]) begin
          stream.push_back(zvb_op("vwsll", "vx", 8, 16, amounts[a], a % 2 == 0));
          stream.push_back(zvb_store(2 * sew, 8));
        end
        stream.push_back(zvb_op("vwsll", "vv", 10, 16, 18));
        stream.push_back(zvb_op("vwsll", "vi", 12, 16, 31, 1'b1));
        stream.push_back(zvb_op("vwsll", "vi", 14, 16, sew - 1));
        add_dump(stream);
      end
    end

    // Counts of zero, all ones and single bits
    for (int i = 0; i < 64; i++) preload_dword(ZvbPage + 3 * 4096 + 8 * i, (i % 3 == 0) ? 64'h0 :
                                             (i % 3 == 1) ? '1 : 64'h1 << i);
    for (int sew = 8; sew <= 64; sew *= 2) begin
      stream.push_back(gen.set_vtype(gen.vlmax_of(sew, 0), sew, 0));
      stream.push_back(vle(sew, 20, ZvbPage + 3 * 4096));
      stream.push_back(zvb_unary_op("vclz", 21, 20));
      stream.push_back(zvb_unary_op("vctz", 22, 20));
      stream.push_back(zvb_unary_op("vcpop.v", 23, 20));
      stream.push_back(zvb_unary_op("vclz", 24, 20, 1'b1));
      stream.push_back(zvb_unary_op("vctz", 25, 20, 1'b1));
      add_dump(stream);
    end
    run_program(stream);
  endtask

  // A neighbouring load traps and is resumed, and Zvbb instructions start at a nonzero vstart
  task automatic test_zvbb_vstart();
    tb_program_t stream;
    $display("  Zvbb and Zvbc around a trapping vle, and resumed at vstart");
    setup_random_env();
    preload_zvb_pages();
    add_prologue(stream);

    // Trap at element 5 of a load, with Zvbb consumers behind it
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(vle(32, 16, ZvbPage));
    stream.push_back(zvb_unary_op("vrev8", 8, 16));
    stream.push_back(vle(32, 12, ZvbFaultPage - 20));
    stream.push_back(zvb_op("vror", "vi", 20, 12, 45, 1'b1));
    stream.push_back(zvb_op("vandn", "vv", 24, 12, 16));
    stream.push_back(gen.set_vtype(16, 32, 1));
    stream.push_back(zvb_op("vwsll", "vv", 16, 12, 14));

    // A trap between a producer and its consumer at SEW 64
    stream.push_back(gen.set_vtype(32, 64, 2));
    stream.push_back(zvb_op("vclmul", "vv", 16, 24, 8));
    stream.push_back(vle(64, 4, ZvbFaultPage + 2 * 4096 - 24));
    stream.push_back(zvb_op("vclmulh", "vx", 20, 4, 64'h8765_4321_0fed_cba9, 1'b1));
    stream.push_back(zvb_unary_op("vclz", 24, 4));

    // Start each instruction part way, as after a trap taken inside it
    stream.push_back(gen.set_vtype(60, 16, 1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 7));
    stream.push_back(zvb_unary_op("vbrev", 8, 12));
    stream.push_back(csr_op("csrrwi", CsrVstart, 3));
    stream.push_back(zvb_op("vrol", "vv", 10, 12, 16, 1'b1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 31));
    stream.push_back(zvb_op("vwsll", "vx", 4, 12, 17));
    stream.push_back(csr_op("csrrwi", CsrVstart, 17));
    stream.push_back(zvb_unary_op("vcpop.v", 14, 12, 1'b1));
    stream.push_back(csr_op("csrrwi", CsrVstart, 30));
    stream.push_back(zvb_op("vror", "vi", 26, 12, 63));
    stream.push_back(csr_read(CsrVstart));
    stream.push_back(gen.set_vtype(30, 64, 2));
    stream.push_back(csr_op("csrrwi", CsrVstart, 29));
    stream.push_back(zvb_op("vclmul", "vx", 16, 24, 64'hffff_0000_1234_5678));
    add_dump(stream);
    u_tlb.set_fault(ZvbFaultPage >> PAGE_BITS, 1);
    u_tlb.set_fault((ZvbFaultPage + 2 * 4096) >> PAGE_BITS, 2);
    run_program(stream);
  endtask

  // vl=0, and vstart at or past vl, write nothing
  task automatic test_zvbb_vl0();
    tb_program_t stream;
    $display("  every Zvbb and Zvbc form at vl=0 and with vstart at and past vl");
    preload_zvb_pages();
    add_prologue(stream);
    for (int sew = 8; sew <= 64; sew *= 2) begin
      stream.push_back(gen.set_vtype(0, sew, 1));
      foreach (zvb_unary[k]) stream.push_back(zvb_unary_op(zvb_unary[k], 8, 16, k % 2 == 1));
      foreach (zvb_binary[k]) begin
        if (zvb_binary[k] inside {"vclmul", "vclmulh"} && sew != 64) continue;
        if (zvb_binary[k] == "vwsll" && sew == 64) continue;
        for (int f = 0; f < zvb_form_count(zvb_binary[k]); f++) begin
          stream.push_back(zvb_op(zvb_binary[k], zvb_form(f), 8, 16, (f == 0) ? 24 : 37,
                                  f == 1));
        end
      end
      stream.push_back(csr_read(CsrVl));
      stream.push_back(gen.set_vtype(10, sew, 1));
      stream.push_back(csr_op("csrrwi", CsrVstart, 10));
      stream.push_back(zvb_unary_op("vrev8", 10, 16));
      stream.push_back(csr_op("csrrwi", CsrVstart, 12));
      stream.push_back(zvb_op("vror", "vi", 12, 16, 40, 1'b1));
      if (sew < 64) begin
        stream.push_back(csr_op("csrrwi", CsrVstart, 11));
        stream.push_back(zvb_op("vwsll", "vi", 20, 16, 3));
      end else begin
        stream.push_back(csr_op("csrrwi", CsrVstart, 30));
        stream.push_back(zvb_op("vclmulh", "vv", 20, 16, 24));
      end
      stream.push_back(csr_read(CsrVstart));
      add_dump(stream);
    end
    run_program(stream);
  endtask

  // Every reserved Zvbb and Zvbc case raises illegal instruction and changes nothing
  task automatic test_zvbc_illegal();
    tb_program_t stream;
    $display("  vclmul at SEW 8 to 32, vwsll at SEW 64, LMUL 8 and each illegal overlap");
    preload_zvb_pages();
    add_prologue(stream);

    // Carry-less products are reserved unless SEW is 64
    for (int sew = 8; sew <= 32; sew *= 2) begin
      stream.push_back(gen.set_vtype(16, sew, 0));
      stream.push_back(zvb_op("vclmul", "vv", 8, 16, 24));
      stream.push_back(zvb_op("vclmul", "vx", 8, 16, 64'h1234, 1'b1));
      stream.push_back(zvb_op("vclmulh", "vv", 8, 16, 24, 1'b1));
      stream.push_back(zvb_op("vclmulh", "vx", 8, 16, 64'h5678));
    end

    // vwsll at SEW 64 and at LMUL 8
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(zvb_op("vwsll", "vv", 8, 16, 24));
    stream.push_back(zvb_op("vwsll", "vx", 8, 16, 3, 1'b1));
    stream.push_back(zvb_op("vwsll", "vi", 8, 16, 3));
    stream.push_back(gen.set_vtype(64, 8, 3));
    stream.push_back(zvb_op("vwsll", "vv", 16, 8, 24));
    stream.push_back(zvb_op("vwsll", "vi", 0, 8, 1));

    // vwsll overlaps: the lowest part of vd, a fractional source, alignment and v0
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(zvb_op("vwsll", "vv", 4, 4, 8));
    stream.push_back(zvb_op("vwsll", "vv", 4, 8, 4));
    stream.push_back(zvb_op("vwsll", "vx", 6, 6, 2, 1'b1));
    stream.push_back(zvb_op("vwsll", "vi", 10, 10, 5));
    stream.push_back(zvb_op("vwsll", "vv", 5, 8, 9));
    stream.push_back(zvb_op("vwsll", "vv", 0, 8, 9, 1'b1));
    stream.push_back(gen.set_vtype(32, 8, 2));
    stream.push_back(zvb_op("vwsll", "vv", 8, 8, 20));
    stream.push_back(zvb_op("vwsll", "vv", 8, 20, 8));
    stream.push_back(zvb_op("vwsll", "vi", 12, 20, 1));
    stream.push_back(gen.set_vtype(8, 16, -1));
    stream.push_back(zvb_op("vwsll", "vv", 4, 4, 8));
    stream.push_back(zvb_op("vwsll", "vv", 4, 8, 4));

    // Misaligned groups and masked writes of v0
    stream.push_back(gen.set_vtype(32, 32, 1));
    stream.push_back(zvb_unary_op("vbrev8", 9, 16));
    stream.push_back(zvb_op("vandn", "vv", 8, 17, 16));
    stream.push_back(zvb_op("vror", "vi", 8, 16, 33, 1'b0));
    stream.push_back(zvb_op("vror", "vi", 0, 16, 33, 1'b1));
    stream.push_back(zvb_unary_op("vclz", 0, 16, 1'b1));
    stream.push_back(gen.set_vtype(32, 64, 2));
    stream.push_back(zvb_op("vclmul", "vv", 0, 16, 24, 1'b1));
    stream.push_back(zvb_op("vclmulh", "vv", 8, 18, 24));

    // vill, then a legal instruction to show nothing changed
    stream.push_back(vsetvl(10, 64'h00d));
    stream.push_back(zvb_unary_op("vrev8", 8, 16));
    stream.push_back(zvb_op("vclmul", "vv", 8, 16, 24));
    stream.push_back(gen.set_vtype(32, 64, 0));
    stream.push_back(zvb_op("vclmul", "vv", 8, 16, 24));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(zvb_op("vwsll", "vv", 4, 8, 9));
    add_dump(stream);
    run_program(stream);
  endtask

  // The legal vwsll overlap, with a source in the highest-numbered register of vd
  task automatic test_zvbb_wide_overlap();
    tb_program_t stream;
    $display("  vwsll with vs2 or vs1 in the upper half of vd, up to v31");
    preload_zvb_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(vle(8, 31, ZvbPage));
    stream.push_back(vle(8, 29, ZvbAmountPage));
    stream.push_back(zvb_op("vwsll", "vv", 30, 31, 29));
    stream.push_back(vle(8, 27, ZvbAmountPage + 64));
    stream.push_back(zvb_op("vwsll", "vv", 26, 2, 27, 1'b1));
    stream.push_back(gen.set_vtype(128, 8, 2));
    stream.push_back(vle(8, 28, ZvbPage + 256));
    stream.push_back(zvb_op("vwsll", "vx", 24, 28, 7));
    stream.push_back(vle(8, 12, ZvbAmountPage + 512));
    stream.push_back(zvb_op("vwsll", "vv", 8, 16, 12));
    stream.push_back(gen.set_vtype(61, 16, 1));
    stream.push_back(vle(16, 22, ZvbPage + 1024));
    stream.push_back(zvb_op("vwsll", "vi", 20, 22, 17, 1'b1));
    stream.push_back(gen.set_vtype(16, 32, 0));
    stream.push_back(zvb_op("vwsll", "vv", 18, 19, 19));
    add_dump(stream);
    run_program(stream);
  endtask

  // Sources last written at another EEW need a reshuffle before the Zvbb instruction
  task automatic test_zvbb_eew_source();
    tb_program_t stream;
    $display("  vle8.v then vrev8.v at e32, and other sources of another EEW back to back");
    preload_zvb_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(256, 8, 2));
    stream.push_back(vle(8, 4, ZvbPage));
    stream.push_back(gen.set_vtype(64, 32, 2));
    stream.push_back(zvb_unary_op("vrev8", 8, 4));
    stream.push_back(vle(16, 12, ZvbPage + 512));
    stream.push_back(zvb_op("vror", "vv", 16, 4, 12, 1'b1));
    stream.push_back(gen.set_vtype(32, 64, 2));
    stream.push_back(zvb_op("vclmul", "vv", 20, 8, 12));
    stream.push_back(zvb_unary_op("vbrev8", 24, 16));
    stream.push_back(vlre(1, 8, 2, ZvbPage + 1024));
    stream.push_back(gen.set_vtype(8, 64, 0));
    stream.push_back(zvb_unary_op("vctz", 3, 2));
    stream.push_back(gen.set_vtype(32, 16, 0));
    stream.push_back(zvb_op("vwsll", "vv", 6, 2, 3));
    stream.push_back(gen.set_vtype(64, 8, 0));
    stream.push_back(zvb_unary_op("vclz", 1, 6, 1'b1));
    stream.push_back(zvb_op("vandn", "vx", 28, 7, 64'h0f0f_f0f0_55aa_33cc));
    add_dump(stream);
    run_program(stream);
  endtask

  // Random stream of the new instructions among integer, memory and configuration ones
  task automatic test_random_zvbb();
    tb_program_t stream;
    $display("  random Zvbb and Zvbc instructions among integer, load and store instructions");
    setup_random_env();
    preload_zvb_pages();
    add_prologue(stream);
    stream.push_back(gen.set_vtype(32, 32, 0));
    for (int i = 0; i < 400; i++) begin
      int unsigned draw;
      int lmul;
      int unsigned sew;
      bit masked;
      draw = gen.rnd(100);
      lmul = gen.cur_lmul;
      sew = gen.cur_sew;
      masked = gen.coin(30);
      if (draw < 6) begin
        sew = 8 << gen.rnd(4);
        lmul = int'(gen.rnd(7)) - 3;
        if (sew > (64 >> (lmul < 0 ? -lmul : 0))) lmul = 0;
        stream.push_back(gen.set_vtype(gen.coin(10) ? 0 : 1 + gen.rnd(gen.vlmax_of(sew, lmul)),
                                       sew, lmul, gen.coin(50), gen.coin(50)));
      end else if (draw < 8) begin
        stream.push_back(csr_op("csrrwi", CsrVstart, gen.rnd(32)));
      end else if (draw < 24) begin
        stream.push_back(zvb_unary_op(zvb_unary[gen.rnd(6)], gen.pick_reg(lmul), gen.pick_reg(lmul),
                                      masked));
      end else if (draw < 50) begin
        string name;
        int unsigned f;
        name = zvb_binary[gen.rnd(4)];
        if (gen.coin((sew == 64) ? 40 : 4)) name = gen.coin(50) ? "vclmul" : "vclmulh";
        f = gen.rnd(zvb_form_count(name));
        stream.push_back(zvb_op(name, zvb_form(f), gen.pick_reg((name == "vwsll") ? lmul + 1 : lmul),
                                gen.pick_reg(lmul), (f == 0) ? longint'(gen.pick_reg(lmul)) :
                                (f == 1) ? zvb_amount(sew) : longint'(gen.rnd(64)), masked));
      end else if (draw < 70) begin
        stream.push_back(gen.random_int_insn());
      end else if (draw < 85) begin
        stream.push_back(vle(sew, gen.pick_reg(lmul), ZvbPage + sew / 8 * gen.rnd(2048), masked));
      end else begin
        stream.push_back(gen.random_mem_insn());
      end
      if (i % 100 == 99) add_dump(stream);
    end
    add_dump(stream);
    run_program(stream);
  endtask

  task automatic run_zvbb_test(string name, output bit found);
    found = 1'b1;
    gen = new(seed, DataBase, DataPages);
    case (name)
      "zvbb_shapes": test_zvbb_shapes();
      "zvbb_fractional": test_zvbb_fractional();
      "zvbb_amounts": test_zvbb_amounts();
      "zvbb_vstart": test_zvbb_vstart();
      "zvbb_vl0": test_zvbb_vl0();
      "zvbc_illegal": test_zvbc_illegal();
      "zvbb_wide_overlap": test_zvbb_wide_overlap();
      "zvbb_eew_source": test_zvbb_eew_source();
      "random_zvbb": test_random_zvbb();
      default: found = 1'b0;
    endcase
  endtask

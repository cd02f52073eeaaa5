// Reference model memory access checks

module ref_mem_tb;

  import spw_fp_pkg::*;
  import spw_ref_dec_pkg::*;
  import spw_ref_pkg::*;

  localparam longint unsigned Page = 4096;
  localparam longint unsigned Base = 64'h0001_0000;

  // Identity translation with page faults, memory bytes a fixed function of the address
  class flat_mem extends ref_mem_cb;
    byte unsigned bytes[longint unsigned];
    int fault[longint unsigned];
    logic [1:0] error_block[longint unsigned];

    function int translate(longint unsigned vaddr, bit is_store, output longint unsigned paddr);
      paddr = vaddr;
      return fault.exists(vaddr / Page) ? fault[vaddr/Page] : 0;
    endfunction

    function bit read_byte(longint unsigned paddr, output byte unsigned value);
      value = bytes.exists(paddr) ? bytes[paddr] : fill(paddr);
      return error_block.exists(paddr / 32);
    endfunction

    function bit write_byte(longint unsigned paddr, byte unsigned value);
      if (error_block.exists(paddr / 32)) return 1;
      bytes[paddr] = value;
      return 0;
    endfunction

    function logic [1:0] error_resp(longint unsigned paddr);
      return error_block[paddr/32];
    endfunction
  endclass

  flat_mem mem;
  ref_model model;
  int passed = 0;
  int failed = 0;
  string current = "";

  function automatic byte unsigned fill(longint unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ 8'h5a);
  endfunction

  function automatic logic [63:0] mem_value(longint unsigned addr, int bytes);
    logic [63:0] value;
    value = '0;
    for (int k = 0; k < bytes; k++) value[8*k+:8] = mem.bytes.exists(addr + k) ? mem.bytes[addr+k] : fill(addr + k);
    return value;
  endfunction

  // Register bytes that no access writes
  function automatic byte unsigned reg_fill(int r, int j);
    return 8'(r * 64 + j * 3 + 8'h11);
  endfunction

  function automatic logic [63:0] reg_value(int base, int index, int bytes);
    logic [63:0] value;
    int offset;
    value  = '0;
    offset = index * bytes;
    for (int k = 0; k < bytes; k++) value[8*k+:8] = model.vreg[base+(offset+k)/64][(offset+k)%64];
    return value;
  endfunction

  function automatic void set_reg_value(int base, int index, int bytes, logic [63:0] value);
    int offset;
    offset = index * bytes;
    for (int k = 0; k < bytes; k++) model.vreg[base+(offset+k)/64][(offset+k)%64] = value[8*k+:8];
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", current, what);
    end
  endfunction

  // Fresh state for one case
  function automatic void start(string name);
    current = name;
    $display("ref-mem: %s", name);
    mem.bytes.delete();
    mem.fault.delete();
    mem.error_block.delete();
    model.reset();
    foreach (model.vreg[r, j]) model.vreg[r][j] = reg_fill(r, j);
  endfunction

  // Encodings
  function automatic logic [2:0] width_of(int eew);
    case (eew)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  function automatic logic [31:0] enc(bit store, int nf, logic [1:0] mop, bit masked,
                                      logic [4:0] field2, int eew, int vd);
    return {3'(nf - 1), 1'b0, mop, !masked, field2, 5'd10, width_of(eew), 5'(vd),
            store ? OPC_STORE_FP : OPC_LOAD_FP};
  endfunction

  function automatic ref_report_t run(logic [31:0] insn, logic [63:0] rs1, logic [63:0] rs2 = 0);
    return model.step(insn, rs1, rs2, 64'd0, 8'd0);
  endfunction

  function automatic void set_vtype(int avl, int sew, int lmul_log2);
    logic [31:0] insn;
    logic [10:0] zimm;
    zimm = {3'b000, 1'b0, 1'b0, 3'($clog2(sew / 8)), 3'(lmul_log2)};
    insn = {1'b0, zimm, 5'd10, 3'b111, 5'd5, OPC_OP_V};
    void'(run(insn, 64'(avl)));
    check(model.vl == avl, $sformatf("vl %0d after vsetvli, expected %0d", model.vl, avl));
  endfunction

  function automatic void check_done(ref_report_t report);
    check(report.status == STATUS_DONE,
          $sformatf("status %0d cause %0d vstart %0d, expected done", report.status, report.cause,
                    report.vstart));
    check(model.vstart == 0, $sformatf("vstart %0d after a clean access", model.vstart));
  endfunction

  function automatic void check_trap(ref_report_t report, logic [5:0] cause, logic [63:0] tval,
                                     int vstart);
    check(report.status == STATUS_MEM_TRAP && report.cause == cause && report.tval == tval
          && report.vstart == vstart && model.vstart == vstart,
          $sformatf("status %0d cause %0d tval %h vstart %0d (CSR %0d), expected trap %0d at %h, %0d",
                    report.status, report.cause, report.tval, report.vstart, model.vstart, cause,
                    tval, vstart));
  endfunction

  // Element i of a load is the memory value at its address, or the register's old bytes
  function automatic void check_elem(int vd, int i, int bytes, longint unsigned addr, bit written);
    logic [63:0] want;
    logic [63:0] have;
    want = '0;
    if (written) begin
      want = mem_value(addr, bytes);
    end else begin
      for (int k = 0; k < bytes; k++) want[8*k+:8] = reg_fill(vd + (i * bytes + k) / 64, (i * bytes + k) % 64);
    end
    have = reg_value(vd, i, bytes);
    check(have == want, $sformatf("v%0d element %0d (e%0d) %h, expected %h (%s)", vd, i, 8 * bytes,
                                  have, want, written ? "loaded" : "undisturbed"));
  endfunction

  function automatic void check_stored(longint unsigned addr, int bytes, logic [63:0] value,
                                       bit written);
    logic [63:0] have;
    logic [63:0] want;
    have = mem_value(addr, bytes);
    want = value;
    if (!written) for (int k = 0; k < bytes; k++) want[8*k+:8] = fill(addr + k);
    check(have == want, $sformatf("memory %h (%0d bytes) %h, expected %h", addr, bytes, have, want));
  endfunction

  // Strided loads and stores
  task automatic strided_cases();
    ref_report_t report;
    longint stride[4] = '{0, -12, 24, -1};
    for (int s = 0; s < 4; s++) begin
      int eew;
      eew = 8 << s;
      foreach (stride[k]) begin
        longint step;
        longint unsigned base;
        step = stride[k] * (eew / 8);
        base = Base + 2 * Page;
        start($sformatf("vlse%0d stride %0d", eew, step));
        set_vtype(13, eew, 1);
        report = run(enc(0, 1, 2'b10, 0, 5'd11, eew, 8), base, 64'(step));
        check_done(report);
        for (int i = 0; i < 13; i++) check_elem(8, i, eew / 8, base + i * step, 1);
        for (int i = 13; i < 16; i++) check_elem(8, i, eew / 8, 0, 0);
      end
    end

    // Stores, where the last element to an address wins
    for (int s = 0; s < 4; s++) begin
      int eew;
      eew = 8 << s;
      foreach (stride[k]) begin
        longint step;
        longint unsigned base;
        step = stride[k] * (eew / 8);
        base = Base + 2 * Page;
        start($sformatf("vsse%0d stride %0d", eew, step));
        set_vtype(11, eew, 1);
        report = run(enc(1, 1, 2'b10, 0, 5'd11, eew, 4), base, 64'(step));
        check_done(report);
        if (step == 0) check_stored(base, eew / 8, reg_value(4, 10, eew / 8), 1);
        else for (int i = 0; i < 11; i++) check_stored(base + i * step, eew / 8, reg_value(4, i, eew / 8), 1);
      end
    end
  endtask

  // Indexed accesses at every index width with every data width
  task automatic indexed_cases();
    ref_report_t report;
    for (int s = 0; s < 4; s++) begin
      for (int x = 0; x < 4; x++) begin
        for (int store = 0; store < 2; store++) begin
          int sew;
          int index_eew;
          int vl;
          longint unsigned offset[8];
          sew = 8 << s;
          index_eew = 8 << x;
          vl = 8;
          start($sformatf("%s%0d.v at e%0d", store ? "vsoxei" : "vluxei", index_eew, sew));

          // Offsets below 256, descending, aligned to the data width
          for (int i = 0; i < vl; i++) begin
            offset[i] = ((vl - 1 - i) * 13 * (sew / 8)) % 256 & ~(sew / 8 - 1);
            set_reg_value(24, i, index_eew / 8, 64'(offset[i]));
          end
          set_vtype(vl, sew, 0);
          report = run(enc(store, 1, store ? 2'b11 : 2'b01, 0, 5'd24, index_eew, 8), Base + 100 * (sew / 8));
          check_done(report);
          for (int i = 0; i < vl; i++) begin
            if (store) begin
              bit last;
              last = 1;
              for (int j = i + 1; j < vl; j++) if (offset[j] == offset[i]) last = 0;
              if (last) check_stored(Base + 100 * (sew / 8) + offset[i], sew / 8, reg_value(8, i, sew / 8), 1);
            end else begin
              check_elem(8, i, sew / 8, Base + 100 * (sew / 8) + offset[i], 1);
            end
          end
        end
      end
    end

    // Index values are unsigned, so an index with its top bit set goes up, never down
    start("vluxei8 with index 0xf0 at e8");
    set_reg_value(24, 0, 1, 64'hf0);
    set_vtype(1, 8, 0);
    report = run(enc(0, 1, 2'b01, 0, 5'd24, 8, 8), Base);
    check_done(report);
    check_elem(8, 0, 1, Base + 64'hf0, 1);
  endtask

  // Segment accesses in the three addressing modes
  task automatic segment_cases();
    ref_report_t report;
    for (int nf = 2; nf <= 8; nf++) begin
      for (int mode = 0; mode < 3; mode++) begin
        int eew;
        int emul_regs;
        int vl;
        longint stride;
        longint unsigned base;
        eew = (nf % 2 == 0) ? 16 : 32;
        emul_regs = (nf <= 4) ? 2 : 1;
        vl = (emul_regs == 2) ? 40 : 9;
        if (eew == 32 && emul_regs == 2) vl = 20;
        stride = (mode == 1) ? -longint'(nf * eew / 8 + 8) : 0;
        base = Base + 3 * Page;
        start($sformatf("%s seg%0d e%0d", mode == 0 ? "vlseg" : mode == 1 ? "vlsseg" : "vluxseg", nf,
                        eew));
        if (mode == 2) begin
          set_vtype(vl, eew, emul_regs == 2 ? 1 : 0);
          for (int i = 0; i < vl; i++) set_reg_value(24, i, eew / 8, 64'(((i * 7) % vl) * nf * eew / 8));
        end
        set_vtype(vl, eew, emul_regs == 2 ? 1 : 0);
        case (mode)
          0: report = run(enc(0, nf, 2'b00, 0, 5'd0, eew, 8), base);
          1: report = run(enc(0, nf, 2'b10, 0, 5'd11, eew, 8), base, 64'(stride));
          default: report = run(enc(0, nf, 2'b01, 0, 5'd24, eew, 8), base);
        endcase
        check_done(report);
        for (int i = 0; i < vl; i++) begin
          for (int f = 0; f < nf; f++) begin
            longint unsigned addr;
            case (mode)
              0: addr = base + (i * nf + f) * (eew / 8);
              1: addr = base + i * stride + f * (eew / 8);
              default: addr = base + ((i * 7) % vl) * nf * eew / 8 + f * (eew / 8);
            endcase
            check_elem(8 + f * emul_regs, i, eew / 8, addr, 1);
          end
        end
      end
    end

    // Segment store, field f from the group f * EMUL after vs3
    start("vssseg3e64 stride -40");
    set_vtype(8, 64, 1);
    report = run(enc(1, 3, 2'b10, 0, 5'd11, 64, 2), Base + 5 * Page, -64'sd40);
    check_done(report);
    for (int f = 0; f < 3; f++) begin
      for (int i = 0; i < 8; i++) check_stored(Base + 5 * Page - i * 40 + f * 8, 8, reg_value(2 + 2 * f, i, 8), 1);
    end
  endtask

  // Fault-only-first loads
  task automatic fof_cases();
    ref_report_t report;
    longint unsigned page;
    page = Base + 6 * Page;

    for (int k = 0; k < 3; k++) begin
      int at;
      at = (k == 0) ? 1 : (k == 1) ? 5 : 31;
      start($sformatf("vle16ff faulting at element %0d", at));
      mem.fault[page/Page] = 1;
      set_vtype(32, 16, 0);
      report = run(enc(0, 1, 2'b00, 0, 5'b10000, 16, 8), page - at * 2);
      check_done(report);
      check(model.vl == at, $sformatf("vl %0d, expected %0d", model.vl, at));
      for (int i = 0; i < 32; i++) check_elem(8, i, 2, page - at * 2 + i * 2, i < at);
    end

    start("vle64ff faulting at element 0");
    mem.fault[page/Page] = 1;
    set_vtype(8, 64, 0);
    report = run(enc(0, 1, 2'b00, 0, 5'b10000, 64, 8), page);
    check_trap(report, CAUSE_LOAD_PAGE, page, 0);
    check(model.vl == 8, $sformatf("vl %0d after a trap at element 0", model.vl));
    for (int i = 0; i < 8; i++) check_elem(8, i, 8, 0, 0);

    start("vle32ff resumed at vstart 3, faulting at element 3");
    mem.fault[page/Page] = 2;
    set_vtype(16, 32, 0);
    model.vstart = 3;
    report = run(enc(0, 1, 2'b00, 0, 5'b10000, 32, 8), page - 12);
    check_done(report);
    check(model.vl == 3, $sformatf("vl %0d, expected 3", model.vl));
    for (int i = 0; i < 16; i++) check_elem(8, i, 4, 0, 0);

    start("masked vle8ff, element 0 inactive on the faulting page");
    mem.fault[page/Page] = 1;
    set_vtype(16, 8, 0);
    model.vreg[0][0] = 8'hfe;
    model.vreg[0][1] = 8'hff;
    report = run(enc(0, 1, 2'b00, 1, 5'b10000, 8, 8), page);
    check_done(report);
    check(model.vl == 1, $sformatf("vl %0d, expected 1", model.vl));

    // A trim inside segment k leaves every field of segment k unwritten
    for (int nf = 2; nf <= 8; nf += 3) begin
      int at;
      int field;
      at = nf + 1;
      field = nf - 1;
      start($sformatf("vlseg%0de8ff faulting in field %0d of segment %0d", nf, field, at));
      mem.fault[page/Page] = 1;
      set_vtype(24, 8, 0);
      report = run(enc(0, nf, 2'b00, 0, 5'b10000, 8, 8), page - at * nf - field);
      check_done(report);
      check(model.vl == at, $sformatf("vl %0d, expected %0d", model.vl, at));
      for (int i = 0; i < 24; i++) begin
        for (int f = 0; f < nf; f++) check_elem(8 + f, i, 1, page - at * nf - field + i * nf + f, i < at);
      end
    end

    start("vlseg4e32ff faulting in field 1 of segment 0");
    mem.fault[page/Page] = 1;
    set_vtype(4, 32, 0);
    report = run(enc(0, 4, 2'b00, 0, 5'b10000, 32, 8), page - 4);
    check_trap(report, CAUSE_LOAD_PAGE, page, 0);
    for (int f = 0; f < 4; f++) check_elem(8 + f, 0, 4, 0, 0);
  endtask

  // Precise traps: page faults, misaligned elements, masks and resumption
  task automatic trap_cases();
    ref_report_t report;
    longint unsigned page;
    page = Base + 8 * Page;

    for (int nf = 2; nf <= 8; nf += 6) begin
      start($sformatf("vlseg%0de16 faulting in field %0d of segment 2", nf, nf - 1));
      mem.fault[page/Page] = 1;
      set_vtype(6, 16, 0);
      report = run(enc(0, nf, 2'b00, 0, 5'd0, 16, 8), page - 2 * nf * 2 - (nf - 1) * 2);
      check_trap(report, CAUSE_LOAD_PAGE, page, 2);
      for (int i = 0; i < 6; i++) begin
        for (int f = 0; f < nf; f++) begin
          check_elem(8 + f, i, 2, page - 2 * nf * 2 - (nf - 1) * 2 + (i * nf + f) * 2, i < 2);
        end
      end

      // Resume once the page is mapped
      mem.fault.delete();
      report = run(enc(0, nf, 2'b00, 0, 5'd0, 16, 8), page - 2 * nf * 2 - (nf - 1) * 2);
      check_done(report);
      for (int i = 0; i < 6; i++) begin
        for (int f = 0; f < nf; f++) begin
          check_elem(8 + f, i, 2, page - 2 * nf * 2 - (nf - 1) * 2 + (i * nf + f) * 2, 1);
        end
      end
    end

    start("vsseg4e32 faulting in field 2 of segment 1");
    mem.fault[page/Page] = 1;
    set_vtype(4, 32, 0);
    report = run(enc(1, 4, 2'b00, 0, 5'd0, 32, 4), page - 16 - 8);
    check_trap(report, CAUSE_STORE_PAGE, page, 1);
    for (int i = 0; i < 4; i++) begin
      for (int f = 0; f < 4; f++) begin
        longint unsigned addr;
        addr = page - 16 - 8 + (i * 4 + f) * 4;
        if (addr < page) check_stored(addr, 4, reg_value(4 + f, i, 4), i < 1);
      end
    end

    start("vlse32 with a misaligned element 1 ahead of a page fault at element 3");
    mem.fault[page/Page] = 1;
    set_vtype(8, 32, 0);
    report = run(enc(0, 1, 2'b10, 0, 5'd11, 32, 8), page - 3 * 64 - 2, 64);
    check_trap(report, CAUSE_LOAD_MISALIGNED, page - 3 * 64 - 2, 0);
    report = run(enc(0, 1, 2'b10, 0, 5'd11, 32, 8), page - 3 * 64, 64'd66);
    check_trap(report, CAUSE_LOAD_MISALIGNED, page - 3 * 64 + 66, 1);
    for (int i = 0; i < 8; i++) check_elem(8, i, 4, page - 3 * 64, i < 1);

    start("vluxei16 at e64, page fault at element 3 ahead of a misaligned element 4");
    mem.fault[page/Page] = 1;
    set_vtype(8, 64, 0);
    for (int i = 0; i < 8; i++) set_reg_value(24, i, 2, 64'(i * 8));
    set_reg_value(24, 3, 2, 64'd64);
    set_reg_value(24, 4, 2, 64'd36);
    report = run(enc(0, 1, 2'b01, 0, 5'd24, 16, 8), page - 64);
    check_trap(report, CAUSE_LOAD_PAGE, page, 3);
    for (int i = 0; i < 8; i++) check_elem(8, i, 8, page - 64 + i * 8, i < 3);

    start("vsoxei8 at e16 with a misaligned element 5");
    set_vtype(8, 16, 0);
    for (int i = 0; i < 8; i++) set_reg_value(24, i, 1, 64'(i * 2 + (i == 5)));
    report = run(enc(1, 1, 2'b11, 0, 5'd24, 8, 4), page + Page);
    check_trap(report, CAUSE_STORE_MISALIGNED, page + Page + 11, 5);
    for (int i = 0; i < 8; i++) if (i != 5) check_stored(page + Page + i * 2, 2, reg_value(4, i, 2), i < 5);

    start("masked-off elements on a faulting page and misaligned ones never trap");
    mem.fault[page/Page] = 1;
    set_vtype(16, 32, 0);
    model.vreg[0][0] = 8'h0f;
    model.vreg[0][1] = 8'h00;
    report = run(enc(0, 1, 2'b10, 1, 5'd11, 32, 8), page - 16, 64'd4);
    check_done(report);
    for (int i = 0; i < 16; i++) check_elem(8, i, 4, page - 16 + i * 4, i < 4);
    report = run(enc(0, 1, 2'b10, 1, 5'd11, 32, 12), page - 16, 64'd6);
    check_trap(report, CAUSE_LOAD_MISALIGNED, page - 16 + 6, 1);
    model.vreg[0][0] = 8'h01;
    model.vstart = 0;
    report = run(enc(0, 1, 2'b10, 1, 5'd11, 32, 12), page - 16, 64'd6);
    check_done(report);

    start("vlsseg8e8 resumed from vstart 3 leaves segments below 3 undisturbed");
    set_vtype(6, 8, 0);
    model.vstart = 3;
    report = run(enc(0, 8, 2'b10, 0, 5'd11, 8, 16), Base, 64'd100);
    check_done(report);
    for (int i = 0; i < 6; i++) begin
      for (int f = 0; f < 8; f++) check_elem(16 + f, i, 1, Base + i * 100 + f, i >= 3);
    end

    start("vstart at vl writes nothing");
    set_vtype(6, 8, 0);
    model.vstart = 6;
    report = run(enc(0, 1, 2'b10, 0, 5'd11, 8, 16), Base, 64'd100);
    check_done(report);
    for (int i = 0; i < 8; i++) check_elem(16, i, 1, 0, 0);
  endtask

  // The error record keeps the first error beat's response code, and a later error sets overflow
  task automatic error_cases();
    ref_report_t report;
    start("vle8 over a DECERR block, then vse8 over a SLVERR block");
    mem.error_block[(Base+64)/32] = 2'b11;
    mem.error_block[(Base+Page)/32] = 2'b10;
    set_vtype(16, 8, 0);
    report = run(enc(0, 1, 2'b00, 0, 5'd0, 8, 8), Base + 56);
    check_done(report);
    check(model.err_info[0] && model.err_info[4:3] == 2'b11 && !model.err_info[2]
          && model.err_addr == 56'(Base + 64),
          $sformatf("error record %h at %h, expected a DECERR read at %h", model.err_info,
                    model.err_addr, Base + 64));
    report = run(enc(1, 1, 2'b00, 0, 5'd0, 8, 8), Base + Page);
    check_done(report);
    check(model.err_info[1] && model.err_info[4:3] == 2'b11,
          $sformatf("error record %h after a second error, expected overflow", model.err_info));
    model.err_info = '0;
    report = run(enc(1, 1, 2'b00, 0, 5'd0, 8, 8), Base + Page);
    check(model.err_info[0] && model.err_info[4:3] == 2'b10 && model.err_info[2],
          $sformatf("error record %h, expected a SLVERR write", model.err_info));

    start("masked vse16 and vle16 whose first beat holds only an inactive element");
    mem.error_block[Base/32] = 2'b10;
    set_vtype(16, 16, 0);
    model.vreg[0][0] = 8'hfe;
    model.vreg[0][1] = 8'hff;
    report = run(enc(1, 1, 2'b00, 1, 5'd0, 16, 8), Base + 30);
    check_done(report);
    check(model.err_info[0] && model.err_info[2] && model.err_addr == 56'(Base),
          $sformatf("error record %h at %h, expected a write at %h", model.err_info,
                    model.err_addr, Base));
    for (int i = 0; i < 16; i++) check_stored(Base + 30 + i * 2, 2, reg_value(8, i, 2), i > 0);
    model.err_info = '0;
    report = run(enc(0, 1, 2'b00, 1, 5'd0, 16, 12), Base + 30);
    check_done(report);
    check(model.err_info[0] && !model.err_info[2] && model.err_addr == 56'(Base),
          $sformatf("error record %h at %h, expected a read at %h", model.err_info,
                    model.err_addr, Base));
    for (int i = 0; i < 16; i++) check_elem(12, i, 2, Base + 30 + i * 2, i > 0);

    start("masked vle32 with inactive elements on a faulting page or misaligned records nothing");
    mem.fault[(Base+Page)/Page] = 1;
    mem.error_block[(Base+Page)/32] = 2'b11;
    set_vtype(8, 32, 0);
    model.vreg[0][0] = 8'h0f;
    report = run(enc(0, 1, 2'b00, 1, 5'd0, 32, 8), Base + Page - 16);
    check_done(report);
    model.vreg[0][0] = 8'h00;
    report = run(enc(0, 1, 2'b00, 1, 5'd0, 32, 8), Base + Page - 14);
    check_done(report);
    check(!model.err_info[0], $sformatf("error record %h, expected none", model.err_info));
  endtask

  initial begin
    mem   = new();
    model = new(mem);
    strided_cases();
    indexed_cases();
    segment_cases();
    fof_cases();
    trap_cases();
    error_cases();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model memory checks failed");
    $finish;
  end

endmodule

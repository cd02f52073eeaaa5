// Sparwood-VPU reference model

package spw_ref_pkg;

  import spw_fp_pkg::*;
  import spw_ref_fp_pkg::*;
  import spw_ref_dec_pkg::*;
  import spw_ref_crypto_pkg::crypto_is_op_ve;
  import spw_ref_crypto_pkg::crypto_legal;
  import spw_ref_crypto_pkg::crypto_step;

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Memory and translation, supplied by the testbench
  virtual class ref_mem_cb;
    pure virtual function int translate(longint unsigned vaddr, bit is_store,
                                        output longint unsigned paddr);
    pure virtual function bit read_byte(longint unsigned paddr, output byte unsigned value);
    pure virtual function bit write_byte(longint unsigned paddr, byte unsigned value);

    // Give the response code of an erroring byte. A memory that models no codes reports SLVERR.
    virtual function logic [1:0] error_resp(longint unsigned paddr);
      return RESP_SLVERR;
    endfunction

    // Tell whether a beat that carries no byte of the access gets an AXI error. The default asks
    // read_byte, which changes no memory.
    virtual function bit beat_error(longint unsigned paddr, bit is_write);
      byte unsigned value;
      return read_byte(paddr, value);
    endfunction
  endclass

  typedef struct packed {
    logic [1:0] status;
    logic [5:0] cause;
    logic [63:0] tval;
    int unsigned vstart;
    bit result_valid;
    logic [63:0] result;
  } ref_report_t;

  localparam logic [1:0] STATUS_DONE = 2'd0;
  localparam logic [1:0] STATUS_ILLEGAL = 2'd1;
  localparam logic [1:0] STATUS_MEM_TRAP = 2'd2;

  localparam logic [5:0] CAUSE_ILLEGAL = 6'd2;
  localparam logic [5:0] CAUSE_LOAD_MISALIGNED = 6'd4;
  localparam logic [5:0] CAUSE_LOAD_ACCESS = 6'd5;
  localparam logic [5:0] CAUSE_STORE_MISALIGNED = 6'd6;
  localparam logic [5:0] CAUSE_STORE_ACCESS = 6'd7;
  localparam logic [5:0] CAUSE_LOAD_PAGE = 6'd13;
  localparam logic [5:0] CAUSE_STORE_PAGE = 6'd15;

  // Error-record block size, one AXI beat
  localparam int unsigned BEAT_BYTES = 32;

  function automatic bit legal(input logic [31:0] insn, input logic [63:0] vtype,
                               input int unsigned vl, input int unsigned vstart,
                               input logic [2:0] frm);
    if (crypto_is_op_ve(insn)) return crypto_legal(insn, vtype, vl, vstart);
    return ref_dec::insn_legal(insn, vtype, vl, vstart, frm);
  endfunction

  function automatic void vsetvl_exec(input logic [31:0] insn, input logic [63:0] rs1_value,
                                      input logic [63:0] rs2_value, input logic [63:0] old_vtype,
                                      input int unsigned old_vl, output logic [63:0] new_vtype,
                                      output int unsigned new_vl);
    ref_dec::vsetvl_compute(insn, rs1_value, rs2_value, old_vtype, old_vl, new_vtype, new_vl);
  endfunction

  // Sign-extend the low bits of a value
  function automatic logic [63:0] sext(input logic [63:0] value, input int bits);
    if (bits >= 64) return value;
    return (value[bits-1]) ? (value | ~((64'd1 << bits) - 1)) : (value & ((64'd1 << bits) - 1));
  endfunction

  function automatic logic [63:0] zext(input logic [63:0] value, input int bits);
    if (bits >= 64) return value;
    return value & ((64'd1 << bits) - 1);
  endfunction

  function automatic fp_fmt_e fmt_of(input int bits);
    case (bits)
      16: return FMT_F16;
      32: return FMT_F32;
      default: return FMT_F64;
    endcase
  endfunction

  // Fixed-point rounding increment for a right shift by d bits
  function automatic logic [127:0] round_increment(input logic [127:0] value, input int d,
                                                   input logic [1:0] vxrm);
    bit lsb;
    bit half;
    bit rest;
    if (d <= 0) return '0;
    lsb  = value[d];
    half = value[d-1];
    rest = (d >= 2) ? ((value & ((128'd1 << (d - 1)) - 1)) != 0) : 1'b0;
    case (vxrm)
      2'd0: return 128'(half);
      2'd1: return 128'(half && (rest || lsb));
      2'd2: return '0;
      default: return 128'(!lsb && (half || rest));
    endcase
  endfunction

  class ref_model;
    byte unsigned vreg[32][64];
    logic [63:0] vtype;
    int unsigned vl;
    int unsigned vstart;
    logic [1:0] vxrm;
    bit vxsat;
    logic [2:0] frm;
    logic [4:0] fflags;
    logic [55:0] err_addr;
    logic [63:0] err_info;
    ref_mem_cb mem;

    // Register file as it was before the current instruction
    protected byte unsigned src[32][64];
    protected logic [7:0] cur_tag;
    protected longint unsigned err_block;
    protected bit err_block_valid;

    function new(ref_mem_cb memory);
      mem = memory;
      foreach (vreg[r, j]) vreg[r][j] = 8'h00;
      reset();
    endfunction

    function void reset();
      vtype = VTYPE_VILL;
      vl = 0;
      vstart = 0;
      vxrm = '0;
      vxsat = 0;
      frm = '0;
      fflags = '0;
      err_addr = '0;
      err_info = '0;
    endfunction

    function bit err_pending();
      return err_info[0];
    endfunction

    // Element access on a group based at register base
    protected function logic [63:0] read_elem(input int base, input int index, input int bytes);
      logic [63:0] value;
      int offset;
      value  = '0;
      offset = index * bytes;
      for (int k = 0; k < bytes; k++) begin
        value[8*k+:8] = src[(base+(offset+k)/64)%32][(offset+k)%64];
      end
      return value;
    endfunction

    protected function void write_elem(input int base, input int index, input int bytes,
                                       input logic [63:0] value);
      int offset;
      offset = index * bytes;
      for (int k = 0; k < bytes; k++) begin
        vreg[(base+(offset+k)/64)%32][(offset+k)%64] = value[8*k+:8];
      end
    endfunction

    protected function bit read_mask(input int base, input int index);
      return src[base][index/8][index%8];
    endfunction

    protected function void write_mask(input int base, input int index, input bit value);
      vreg[base][index/8][index%8] = value;
    endfunction

    protected function bit active(input bit vm, input int index);
      return vm || read_mask(0, index);
    endfunction

    // Record an AXI error once per beat of an instruction
    protected function void record_error(input longint unsigned paddr, input bit is_write);
      longint unsigned block;
      block = paddr & ~(64'(BEAT_BYTES) - 64'd1);
      if (err_block_valid && block == err_block) return;
      err_block = block;
      err_block_valid = 1;
      if (err_info[0]) begin
        err_info[1] = 1'b1;
        return;
      end
      err_addr = block[55:0];
      err_info = '0;
      err_info[0] = 1'b1;
      err_info[2] = is_write;
      err_info[4:3] = mem.error_resp(paddr);
      err_info[15:8] = cur_tag;
    endfunction

    function ref_report_t step(logic [31:0] insn, logic [63:0] rs1, logic [63:0] rs2,
                               logic [63:0] frs1, logic [7:0] tag);
      ref_report_t report;
      dec_t d;
      report = '0;
      report.status = STATUS_DONE;
      cur_tag = tag;
      err_block_valid = 0;

      // Element-group crypto
      if (crypto_is_op_ve(insn)) begin
        if (!crypto_step(insn, vtype, vl, vstart, vreg)) begin
          report.status = STATUS_ILLEGAL;
          report.cause  = CAUSE_ILLEGAL;
          report.tval   = {32'd0, insn};
        end
        return report;
      end

      if (!ref_dec::insn_legal(insn, vtype, vl, vstart, frm)) begin
        report.status = STATUS_ILLEGAL;
        report.cause  = CAUSE_ILLEGAL;
        report.tval   = {32'd0, insn};
        return report;
      end

      d   = ref_dec::decode(insn);
      src = vreg;
      case (d.grp)
        GRP_CSR: exec_csr(insn, d, rs1, report);
        GRP_CFG: begin
          ref_dec::vsetvl_compute(insn, rs1, rs2, vtype, vl, vtype, vl);
          report.result_valid = 1;
          report.result = 64'(vl);
          vstart = 0;
        end
        GRP_LOAD, GRP_STORE: exec_mem(d, rs1, rs2, report);
        default: exec_arith(d, insn, rs1, frs1, report);
      endcase
      return report;
    endfunction

    // CSR read and write, returning the old value
    protected function void exec_csr(input logic [31:0] insn, input dec_t d, input logic [63:0] rs1,
                                     inout ref_report_t report);
      logic [63:0] old_value;
      logic [63:0] operand;
      logic [63:0] new_value;
      logic [ 2:0] funct3;
      funct3  = insn[14:12];
      operand = funct3[2] ? {59'd0, insn[19:15]} : rs1;

      case (d.csr)
        CSR_FFLAGS: old_value = {59'd0, fflags};
        CSR_FRM: old_value = {61'd0, frm};
        CSR_FCSR: old_value = {56'd0, frm, fflags};
        CSR_VSTART: old_value = 64'(vstart);
        CSR_VXSAT: old_value = {63'd0, vxsat};
        CSR_VXRM: old_value = {62'd0, vxrm};
        CSR_VCSR: old_value = {61'd0, vxrm, vxsat};
        CSR_VL: old_value = 64'(vl);
        CSR_VTYPE: old_value = vtype;
        CSR_VLENB: old_value = 64'(REF_VLENB);
        CSR_SPWERRADDR: old_value = {8'd0, err_addr};
        default: old_value = err_info;
      endcase
      report.result_valid = 1;
      report.result = old_value;
      if (!d.csr_write) return;

      case (funct3[1:0])
        2'b01:   new_value = operand;
        2'b10:   new_value = old_value | operand;
        default: new_value = old_value & ~operand;
      endcase

      case (d.csr)
        CSR_FFLAGS: fflags = new_value[4:0];
        CSR_FRM: frm = new_value[2:0];
        CSR_FCSR: begin
          fflags = new_value[4:0];
          frm = new_value[7:5];
        end
        CSR_VSTART: vstart = int'(new_value) & VSTART_MASK;
        CSR_VXSAT: vxsat = new_value[0];
        CSR_VXRM: vxrm = new_value[1:0];
        CSR_VCSR: begin
          vxsat = new_value[0];
          vxrm  = new_value[2:1];
        end
        default: begin
          // Clear the error record on a written 1 in bit 0, never on csrrc
          if (funct3[1:0] != 2'b11 && operand[0]) begin
            err_info = '0;
            err_addr = '0;
          end
        end
      endcase
    endfunction

    // Check and translate one element access, returning the trap cause or 0
    protected function logic [5:0] access (input longint unsigned vaddr, input int bytes,
                                           input bit is_store, output longint unsigned paddr);
      int fault;
      paddr = 0;
      if ((vaddr % longint'(bytes)) != 0) begin
        return is_store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      end
      fault = mem.translate(vaddr, is_store, paddr);
      if (fault == 1) return is_store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
      if (fault == 2) return is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      return '0;
    endfunction

    // A unit-stride access without segments moves every 32-byte beat of its body on the pages
    // it translates, so a beat that holds only inactive elements can still fail. A misaligned
    // access moves nothing, and a faulting page is skipped.
    protected function void inactive_beat(input longint unsigned vaddr, input int eew_bytes,
                                          input bit is_store);
      longint unsigned paddr;
      if (vaddr % 64'(eew_bytes) != 0) return;
      if (mem.translate(vaddr, is_store, paddr) != 0) return;
      if (mem.beat_error(paddr, is_store)) record_error(paddr, is_store);
    endfunction

    // Loads and stores, element by element in index order
    protected function void exec_mem(input dec_t d, input logic [63:0] rs1, input logic [63:0] rs2,
                                     inout ref_report_t report);
      bit is_store;
      int sew;
      int eew_bytes;
      int index_bytes;
      int data_emul;
      int field_regs;
      int fields;
      int evl;
      int element_offset;
      longint unsigned vaddr[8];
      longint unsigned paddr[8];
      logic [5:0] cause;
      logic [63:0] value;
      logic [63:0] offset;
      byte unsigned data;
      bit error;

      is_store = (d.grp == GRP_STORE);
      sew = ref_dec::sew_log2(vtype);
      fields = int'(d.nfields);
      index_bytes = 1 << d.mem_eew_log2;
      eew_bytes = (d.mode == MEM_INDEXED) ? (1 << sew) : index_bytes;

      // Effective length and field spacing by mode
      case (d.mode)
        MEM_WHOLE: begin
          evl = fields * int'(REF_VLENB) / eew_bytes;
          field_regs = 1;
          fields = 1;
        end
        MEM_MASK: begin
          evl = (vl + 7) / 8;
          field_regs = 1;
        end
        default: begin
          evl = vl;
          data_emul = ref_dec::lmul_log2(vtype) + int'(d.mem_eew_log2) - sew;
          if (d.mode == MEM_INDEXED) data_emul = ref_dec::lmul_log2(vtype);
          field_regs = ref_dec::group_regs(data_emul);
        end
      endcase

      for (int i = vstart; i < evl; i++) begin
        if (d.mode inside {MEM_UNIT, MEM_STRIDED, MEM_INDEXED, MEM_FOF} && !active(d.vm, i)) begin
          if (d.mode inside {MEM_UNIT, MEM_FOF} && fields == 1) begin
            inactive_beat(rs1 + 64'(i * eew_bytes), eew_bytes, is_store);
          end
          continue;
        end

        // Check every field of the segment before any access
        cause = '0;
        for (int f = 0; f < fields; f++) begin
          case (d.mode)
            MEM_STRIDED: offset = 64'(i) * rs2 + 64'(f * eew_bytes);
            MEM_INDEXED:
            offset = zext(read_elem(int'(d.vs2_reg), i, index_bytes), 8 * index_bytes) +
                64'(f * eew_bytes);
            default: begin
              element_offset = (i * fields + f) * eew_bytes;
              offset = 64'(element_offset);
            end
          endcase
          vaddr[f] = rs1 + offset;
          if (cause == 0) cause = access (vaddr[f], eew_bytes, is_store, paddr[f]);
          if (cause != 0) begin
            if (d.mode == MEM_FOF && i != 0) begin
              vl = i;
              vstart = 0;
              return;
            end
            report.status = STATUS_MEM_TRAP;
            report.cause = cause;
            report.tval = vaddr[f];
            report.vstart = i;
            vstart = i;
            return;
          end
        end

        // Move the data
        for (int f = 0; f < fields; f++) begin
          if (is_store) begin
            value = read_elem(int'(d.vd_reg) + f * field_regs, i, eew_bytes);
            for (int k = 0; k < eew_bytes; k++) begin
              if (mem.write_byte(paddr[f] + 64'(k), value[8*k+:8]))
                record_error(paddr[f] + 64'(k), 1);
            end
          end else begin
            error = 0;
            value = '0;
            for (int k = 0; k < eew_bytes; k++) begin
              if (mem.read_byte(paddr[f] + 64'(k), data)) begin
                record_error(paddr[f] + 64'(k), 0);
                error = 1;
              end
              value[8*k+:8] = data;
            end
            if (!error) write_elem(int'(d.vd_reg) + f * field_regs, i, eew_bytes, value);
          end
        end
      end
      vstart = 0;
    endfunction

    // Element-wise operations, scalar moves, masks, reductions and permutes
    protected function void exec_arith(input dec_t d, input logic [31:0] insn,
                                       input logic [63:0] rs1, input logic [63:0] frs1,
                                       inout ref_report_t report);
      int sew;
      int sew_bits;
      int bytes;
      int vlmax;
      int vd;
      int vs1;
      int vs2;
      logic [63:0] scalar;
      logic [63:0] fscalar;
      fflags_t flags;
      fp_fmt_e fmt;

      sew = ref_dec::sew_log2(vtype);
      sew_bits = 8 << sew;
      bytes = 1 << sew;
      vlmax = ref_dec::vlmax_of(vtype);
      vd = int'(d.vd_reg);
      vs1 = int'(d.vs1_reg);
      vs2 = int'(d.vs2_reg);
      flags = '0;
      fmt = fmt_of(sew_bits);

      // Pick the scalar operand, with unsigned shift and clip immediates
      case (d.src)
        SRC_VI:
        if (d.op inside {OP_SLL, OP_SRL, OP_SRA, OP_NSRL, OP_NSRA, OP_SSRL, OP_SSRA, OP_NCLIPU,
                         OP_NCLIP, OP_WSLL}) begin
          scalar = {59'd0, insn[19:15]};
        end else if (d.op == OP_ROR) begin
          // vror.vi keeps immediate bit 5 in funct6 bit 0
          scalar = {58'd0, insn[26], insn[19:15]};
        end else begin
          scalar = sext({59'd0, insn[19:15]}, 5);
        end
        SRC_VX:  scalar = rs1;
        default: scalar = '0;
      endcase
      fscalar = (sew_bits == 64) ? frs1 : unbox_scalar(frs1, fmt);
      if (d.op == OP_FWMACCBF16) fscalar = unbox_bf16(frs1);

      case (d.op)
        OP_MV_NR: begin
          int elem_bytes;
          int evl;
          elem_bytes = vtype[63] ? 1 : bytes;
          evl = int'(d.nreg) * int'(REF_VLENB) / elem_bytes;
          for (int i = vstart; i < evl; i++) begin
            write_elem(vd, i, elem_bytes, read_elem(vs2, i, elem_bytes));
          end
        end

        OP_MV_X_S: begin
          report.result_valid = 1;
          report.result = sext(read_elem(vs2, 0, bytes), sew_bits);
        end

        OP_FMV_F_S: begin
          report.result_valid = 1;
          report.result = read_elem(vs2, 0, bytes);
          if (sew_bits < 64) report.result = report.result | ~((64'd1 << sew_bits) - 1);
        end

        OP_MV_S_X: if (vstart < vl) write_elem(vd, 0, bytes, rs1);

        OP_FMV_S_F: if (vstart < vl) write_elem(vd, 0, bytes, fscalar);

        OP_CPOP, OP_FIRST: begin
          logic [63:0] count;
          logic [63:0] first;
          count = 0;
          first = '1;
          for (int i = 0; i < vl; i++) begin
            if (active(d.vm, i) && read_mask(vs2, i)) begin
              if (count == 0) first = 64'(i);
              count++;
            end
          end
          report.result_valid = 1;
          report.result = (d.op == OP_CPOP) ? count : first;
        end

        OP_MANDN, OP_MAND, OP_MOR, OP_MXOR, OP_MORN, OP_MNAND, OP_MNOR, OP_MXNOR: begin
          for (int i = vstart; i < vl; i++) begin
            write_mask(vd, i, mask_logic(d.op, read_mask(vs2, i), read_mask(vs1, i)));
          end
        end

        OP_MSBF, OP_MSIF, OP_MSOF: begin
          bit found;
          bit bit_value;
          found = 0;
          for (int i = 0; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            if (found) begin
              bit_value = 0;
            end else if (read_mask(vs2, i)) begin
              found = 1;
              bit_value = (d.op != OP_MSBF);
            end else begin
              bit_value = (d.op != OP_MSOF);
            end
            write_mask(vd, i, bit_value);
          end
        end

        OP_IOTA: begin
          logic [63:0] count;
          count = 0;
          for (int i = 0; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            write_elem(vd, i, bytes, count);
            if (read_mask(vs2, i)) count++;
          end
        end

        OP_ID: begin
          for (int i = vstart; i < vl; i++) begin
            if (active(d.vm, i)) write_elem(vd, i, bytes, 64'(i));
          end
        end

        OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP, OP_SLIDE1DOWN, OP_FSLIDE1UP, OP_FSLIDE1DOWN,
        OP_RGATHER, OP_RGATHEREI16, OP_COMPRESS:
        exec_permute(d, (d.src == SRC_VI) ? {59'd0, insn[19:15]} : rs1, fscalar, vlmax);

        OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX,
        OP_WREDSUMU, OP_WREDSUM:
        exec_int_reduction(d);

        OP_FREDUSUM, OP_FREDOSUM, OP_FREDMIN, OP_FREDMAX, OP_FWREDUSUM, OP_FWREDOSUM: begin
          exec_fp_reduction(d, flags);
          fflags = fflags | 5'(flags);
        end

        default: begin
          if (d.fp_max_sew != 0) begin
            exec_fp_elementwise(d, fscalar, flags);
            fflags = fflags | 5'(flags);
          end else begin
            exec_int_elementwise(d, scalar);
          end
        end
      endcase
      vstart = 0;
    endfunction

    protected function bit mask_logic(input op_e op, input bit a, input bit b);
      case (op)
        OP_MANDN: return a & !b;
        OP_MAND:  return a & b;
        OP_MOR:   return a | b;
        OP_MXOR:  return a ^ b;
        OP_MORN:  return a | !b;
        OP_MNAND: return !(a & b);
        OP_MNOR:  return !(a | b);
        default:  return !(a ^ b);
      endcase
    endfunction

    // Slides, gathers and compress
    protected function void exec_permute(input dec_t d, input logic [63:0] offset,
                                         input logic [63:0] fscalar, input int vlmax);
      int bytes;
      int vd;
      int vs2;
      int vs1;
      logic [63:0] index;
      logic [63:0] value;
      int packed_count;
      bytes = 1 << ref_dec::sew_log2(vtype);
      vd = int'(d.vd_reg);
      vs2 = int'(d.vs2_reg);
      vs1 = int'(d.vs1_reg);
      if (vstart >= vl) return;

      case (d.op)
        OP_SLIDEUP: begin
          for (int i = vstart; i < vl; i++) begin
            if (64'(i) >= offset && active(d.vm, i)) begin
              write_elem(vd, i, bytes, read_elem(vs2, i - int'(offset), bytes));
            end
          end
        end

        OP_SLIDEDOWN: begin
          for (int i = vstart; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            if (offset < 64'(vlmax) && 64'(i) + offset < 64'(vlmax)) begin
              value = read_elem(vs2, i + int'(offset), bytes);
            end else begin
              value = '0;
            end
            write_elem(vd, i, bytes, value);
          end
        end

        OP_SLIDE1UP, OP_FSLIDE1UP: begin
          for (int i = vstart; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            if (i == 0) value = (d.op == OP_SLIDE1UP) ? offset : fscalar;
            else value = read_elem(vs2, i - 1, bytes);
            write_elem(vd, i, bytes, value);
          end
        end

        OP_SLIDE1DOWN, OP_FSLIDE1DOWN: begin
          for (int i = vstart; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            if (i == vl - 1) value = (d.op == OP_SLIDE1DOWN) ? offset : fscalar;
            else value = read_elem(vs2, i + 1, bytes);
            write_elem(vd, i, bytes, value);
          end
        end

        OP_RGATHER, OP_RGATHEREI16: begin
          for (int i = vstart; i < vl; i++) begin
            if (!active(d.vm, i)) continue;
            if (d.src == SRC_VV) begin
              index = (d.op == OP_RGATHEREI16) ? read_elem(vs1, i, 2) : read_elem(vs1, i, bytes);
            end else begin
              index = offset;
            end
            value = (index < 64'(vlmax)) ? read_elem(vs2, int'(index), bytes) : '0;
            write_elem(vd, i, bytes, value);
          end
        end

        default: begin
          packed_count = 0;
          for (int i = 0; i < vl; i++) begin
            if (read_mask(vs1, i)) begin
              write_elem(vd, packed_count, bytes, read_elem(vs2, i, bytes));
              packed_count++;
            end
          end
        end
      endcase
    endfunction

    // Integer reductions into element 0 of vd
    protected function void exec_int_reduction(input dec_t d);
      int sew_bits;
      int bytes;
      int out_bits;
      logic [63:0] acc;
      logic [63:0] element;
      bit is_wide;
      if (vl == 0) return;
      sew_bits = 8 << ref_dec::sew_log2(vtype);
      bytes = 1 << ref_dec::sew_log2(vtype);
      is_wide = d.op inside {OP_WREDSUMU, OP_WREDSUM};
      out_bits = is_wide ? 2 * sew_bits : sew_bits;
      acc = read_elem(int'(d.vs1_reg), 0, out_bits / 8);
      for (int i = 0; i < vl; i++) begin
        if (!active(d.vm, i)) continue;
        element = read_elem(int'(d.vs2_reg), i, bytes);
        case (d.op)
          OP_REDSUM: acc = acc + element;
          OP_WREDSUMU: acc = acc + element;
          OP_WREDSUM: acc = acc + sext(element, sew_bits);
          OP_REDAND: acc = acc & element;
          OP_REDOR: acc = acc | element;
          OP_REDXOR: acc = acc ^ element;
          OP_REDMINU: if (zext(element, sew_bits) < zext(acc, sew_bits)) acc = element;
          OP_REDMAXU: if (zext(element, sew_bits) > zext(acc, sew_bits)) acc = element;
          OP_REDMIN:
          if ($signed(sext(element, sew_bits)) < $signed(sext(acc, sew_bits))) acc = element;
          default:
          if ($signed(sext(element, sew_bits)) > $signed(sext(acc, sew_bits))) acc = element;
        endcase
      end
      write_elem(int'(d.vd_reg), 0, out_bits / 8, acc);
    endfunction

    // FP reductions: the ordered sums in element order, the others in the block's fixed tree
    protected function void exec_fp_reduction(input dec_t d, inout fflags_t flags);
      int sew_bits;
      int bytes;
      int acc_bytes;
      logic [63:0] element;
      logic [63:0] first;
      fp_fmt_e fmt;
      fp_fmt_e acc_fmt;
      bit is_wide;
      bit any_active;
      fflags_t op_flags;
      if (vl == 0) return;
      sew_bits = 8 << ref_dec::sew_log2(vtype);
      bytes = 1 << ref_dec::sew_log2(vtype);
      is_wide = d.op inside {OP_FWREDUSUM, OP_FWREDOSUM};
      acc_bytes = is_wide ? 2 * bytes : bytes;
      fmt = fmt_of(sew_bits);
      acc_fmt = is_wide ? fmt_of(2 * sew_bits) : fmt;
      first = read_elem(int'(d.vs1_reg), 0, acc_bytes);
      op_flags = '0;
      any_active = 0;

      if (d.op inside {OP_FREDOSUM, OP_FWREDOSUM}) begin
        logic [63:0] acc;
        acc = first;
        for (int i = 0; i < vl; i++) begin
          if (!active(d.vm, i)) continue;
          any_active = 1;
          element = read_elem(int'(d.vs2_reg), i, bytes);
          acc = fp_add(acc, acc_fmt, element, fmt, 0, acc_fmt, frm, op_flags);
        end
        if (any_active) flags = flags | op_flags;
        write_elem(int'(d.vd_reg), 0, acc_bytes, any_active ? acc : first);
      end else begin
        int slots;
        int group_elems;
        logic [63:0] identity;
        logic [63:0] tree[$];
        logic [63:0] level[$];

        // Start both accumulator words of every lane at the identity
        slots = 64 / (8 * acc_bytes);
        group_elems = 256 / sew_bits;
        if (d.op inside {OP_FREDMIN, OP_FREDMAX}) identity = canonical_nan(acc_fmt);
        else if (frm == 3'b010) identity = zero(1'b0, acc_fmt);
        else identity = zero(1'b1, acc_fmt);
        tree = {};
        for (int k = 0; k < 8 * slots; k++) tree.push_back(identity);

        // Fold each active element into its lane slot, word by step parity
        for (int i = 0; i < vl; i++) begin
          int group_index;
          int lane;
          int position;
          int word;
          int slot;
          int index;
          if (!active(d.vm, i)) continue;
          any_active = 1;
          group_index = i % group_elems;
          lane = group_index % 4;
          position = group_index / 4;
          if (is_wide) begin
            word = position / slots;
            slot = position % slots;
          end else begin
            word = (i / group_elems) % 2;
            slot = position;
          end
          index = (4 * word + lane) * slots + slot;
          element = read_elem(int'(d.vs2_reg), i, bytes);
          tree[index] = reduce_op(d.op, tree[index], element, fmt, acc_fmt, op_flags);
        end

        // Copy vs1[0] without flags when nothing was active
        if (!any_active) begin
          write_elem(int'(d.vd_reg), 0, acc_bytes, first);
          return;
        end

        // Combine pairs level by level, then vs1[0] last
        while (tree.size() > 1) begin
          level = {};
          for (int j = 0; j < tree.size() / 2; j++) begin
            level.push_back(reduce_op(d.op, tree[2*j], tree[2*j+1], acc_fmt, acc_fmt, op_flags));
          end
          tree = level;
        end
        flags = flags | op_flags;
        write_elem(int'(d.vd_reg), 0, acc_bytes,
                   reduce_op(d.op, first, tree[0], acc_fmt, acc_fmt, flags));
      end
    endfunction

    protected function logic [63:0] reduce_op(input op_e op, input logic [63:0] acc,
                                              input logic [63:0] value, input fp_fmt_e value_fmt,
                                              input fp_fmt_e acc_fmt, inout fflags_t flags);
      case (op)
        OP_FREDMIN: return fp_minmax(acc, value, acc_fmt, 0, flags);
        OP_FREDMAX: return fp_minmax(acc, value, acc_fmt, 1, flags);
        default: return fp_add(acc, acc_fmt, value, value_fmt, 0, acc_fmt, frm, flags);
      endcase
    endfunction

    // Integer element-wise operations
    protected function void exec_int_elementwise(input dec_t d, input logic [63:0] scalar);
      int sew_bits;
      int bytes;
      int vd_bytes;
      int vs2_bytes;
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] old;
      logic [63:0] result;
      bit carry;
      bit sat;
      bit mask_result;

      sew_bits = 8 << ref_dec::sew_log2(vtype);
      bytes = 1 << ref_dec::sew_log2(vtype);
      vd_bytes = (d.vd == OPND_WIDE) ? 2 * bytes : bytes;
      case (d.vs2)
        OPND_WIDE: vs2_bytes = 2 * bytes;
        OPND_EXT2: vs2_bytes = bytes / 2;
        OPND_EXT4: vs2_bytes = bytes / 4;
        OPND_EXT8: vs2_bytes = bytes / 8;
        default:   vs2_bytes = bytes;
      endcase

      for (int i = vstart; i < vl; i++) begin
        carry = read_mask(0, i);

        // Predicated operations skip inactive elements, carry and merge forms see them all
        if (!(d.op inside {OP_ADC, OP_SBC, OP_MADC, OP_MSBC, OP_MERGE, OP_MV}) && !active(d.vm, i))
          continue;
        a   = (d.vs2 == OPND_NONE) ? '0 : read_elem(int'(d.vs2_reg), i, vs2_bytes);
        b   = (d.src == SRC_VV) ? read_elem(int'(d.vs1_reg), i, bytes) : scalar;
        b   = zext(b, sew_bits);
        old = read_elem(int'(d.vd_reg), i, vd_bytes);
        sat = 0;

        if (d.vd == OPND_MASK) begin
          mask_result = int_compare(d.op, a, b, sew_bits, d.vm ? 1'b0 : carry);
          write_mask(int'(d.vd_reg), i, mask_result);
          continue;
        end

        if (d.op == OP_SEXT) result = sext(a, 8 * vs2_bytes);
        else result = int_op(d.op, a, b, old, sew_bits, d.vm ? 1'b0 : carry, sat);
        if (sat) vxsat = 1;
        write_elem(int'(d.vd_reg), i, vd_bytes, result);
      end
    endfunction

    // Mask-producing integer operations
    protected function bit int_compare(input op_e op, input logic [63:0] a, input logic [63:0] b,
                                       input int bits, input bit carry_in);
      logic [64:0] sum;
      logic signed [63:0] sa;
      logic signed [63:0] sb;
      sa = $signed(sext(a, bits));
      sb = $signed(sext(b, bits));
      case (op)
        OP_MADC: begin
          sum = 65'(zext(a, bits)) + 65'(zext(b, bits)) + 65'(carry_in);
          return sum[bits];
        end
        OP_MSBC:  return 65'(zext(a, bits)) < 65'(zext(b, bits)) + 65'(carry_in);
        OP_MSEQ:  return zext(a, bits) == zext(b, bits);
        OP_MSNE:  return zext(a, bits) != zext(b, bits);
        OP_MSLTU: return zext(a, bits) < zext(b, bits);
        OP_MSLT:  return sa < sb;
        OP_MSLEU: return zext(a, bits) <= zext(b, bits);
        OP_MSLE:  return sa <= sb;
        OP_MSGTU: return zext(a, bits) > zext(b, bits);
        default:  return sa > sb;
      endcase
    endfunction

    // Single-width, widening, narrowing and fixed-point integer results
    protected function logic [63:0] int_op(input op_e op, input logic [63:0] a,
                                           input logic [63:0] b, input logic [63:0] old,
                                           input int bits, input bit carry_in, output bit sat);
      int wide_bits;
      int shift;
      logic [63:0] ua;
      logic [63:0] ub;
      logic signed [63:0] sa;
      logic signed [63:0] sb;
      logic signed [127:0] product;
      logic [127:0] wide;
      logic signed [127:0] swide;
      logic signed [127:0] limit_hi;
      logic signed [127:0] limit_lo;
      sat = 0;
      wide_bits = 2 * bits;
      ua = zext(a, bits);
      ub = zext(b, bits);
      sa = $signed(sext(a, bits));
      sb = $signed(sext(b, bits));
      shift = int'(b & 64'(bits - 1));
      limit_hi = (128'sd1 <<< (bits - 1)) - 1;
      limit_lo = -(128'sd1 <<< (bits - 1));

      case (op)
        OP_ADD: return a + b;
        OP_SUB: return a - b;
        OP_RSUB: return b - a;
        OP_ADC: return a + b + 64'(carry_in);
        OP_SBC: return a - b - 64'(carry_in);
        OP_AND: return a & b;
        OP_OR: return a | b;
        OP_XOR: return a ^ b;
        OP_SLL: return a << shift;
        OP_SRL: return ua >> shift;
        OP_SRA: return 64'(sa >>> shift);
        OP_MINU: return (ua < ub) ? a : b;
        OP_MAXU: return (ua > ub) ? a : b;
        OP_MIN: return (sa < sb) ? a : b;
        OP_MAX: return (sa > sb) ? a : b;
        OP_MERGE: return carry_in ? b : a;
        OP_MV: return b;

        // Widening add and subtract
        OP_WADDU: return ua + ub;
        OP_WSUBU: return ua - ub;
        OP_WADD: return 64'(sa) + 64'(sb);
        OP_WSUB: return 64'(sa) - 64'(sb);
        OP_WADDU_W: return a + ub;
        OP_WSUBU_W: return a - ub;
        OP_WADD_W: return a + 64'(sb);
        OP_WSUB_W: return a - 64'(sb);

        OP_ZEXT, OP_SEXT: return a;

        // Narrowing shifts read a 2*SEW source
        OP_NSRL: return a >> (b & 64'(wide_bits - 1));
        OP_NSRA: return 64'($signed(sext(a, wide_bits)) >>> (b & 64'(wide_bits - 1)));

        // Multiply and multiply-add
        OP_MUL: return a * b;
        OP_MULH: begin
          product = 128'(sa) * 128'(sb);
          return 64'(product >>> bits);
        end
        OP_MULHU: begin
          wide = 128'(ua) * 128'(ub);
          return 64'(wide >> bits);
        end
        OP_MULHSU: begin
          product = 128'(sa) * $signed({64'd0, ub});
          return 64'(product >>> bits);
        end
        OP_MACC: return b * a + old;
        OP_NMSAC: return old - b * a;
        OP_MADD: return b * old + a;
        OP_NMSUB: return a - b * old;
        OP_WMULU: return ua * ub;
        OP_WMUL: return 64'(sa * sb);
        OP_WMULSU: return 64'(sa) * ub;
        OP_WMACCU: return old + ua * ub;
        OP_WMACC: return old + 64'(sa * sb);
        OP_WMACCSU: return old + 64'(sb) * ua;
        OP_WMACCUS: return old + ub * 64'(sa);

        // Divide, with the results for zero divisors and overflow
        OP_DIVU: return (ub == 0) ? '1 : ua / ub;
        OP_REMU: return (ub == 0) ? a : ua % ub;
        OP_DIV: begin
          if (sb == 0) return '1;
          if (sa == 64'(limit_lo) && sb == -1) return a;
          return 64'(sa / sb);
        end
        OP_REM: begin
          if (sb == 0) return a;
          if (sa == 64'(limit_lo) && sb == -1) return '0;
          return 64'(sa % sb);
        end

        // Saturating add and subtract
        OP_SADDU, OP_SSUBU: begin
          wide = (op == OP_SADDU) ? 128'(ua) + 128'(ub) : 128'(ua) - 128'(ub);
          if (op == OP_SADDU && wide >= (128'd1 << bits)) begin
            sat = 1;
            return '1;
          end
          if (op == OP_SSUBU && ua < ub) begin
            sat = 1;
            return '0;
          end
          return wide[63:0];
        end
        OP_SADD, OP_SSUB: begin
          swide = (op == OP_SADD) ? 128'(sa) + 128'(sb) : 128'(sa) - 128'(sb);
          return saturate(swide, limit_hi, limit_lo, sat);
        end

        // Averaging add and subtract
        OP_AADDU, OP_ASUBU: begin
          wide = (op == OP_AADDU) ? 128'(ua) + 128'(ub) : 128'(ua) - 128'(ub);
          return 64'((wide >> 1) + round_increment(wide, 1, vxrm));
        end
        OP_AADD, OP_ASUB: begin
          swide = (op == OP_AADD) ? 128'(sa) + 128'(sb) : 128'(sa) - 128'(sb);
          return 64'((swide >>> 1) + $signed(round_increment(swide, 1, vxrm)));
        end

        // Fractional multiply with rounding and saturation
        OP_SMUL: begin
          product = 128'(sa) * 128'(sb);
          swide   = (product >>> (bits - 1)) + $signed(round_increment(product, bits - 1, vxrm));
          return saturate(swide, limit_hi, limit_lo, sat);
        end

        // Scaling shifts
        OP_SSRL: return 64'((128'(ua) >> shift) + round_increment(128'(ua), shift, vxrm));
        OP_SSRA: return 64'((128'(sa) >>> shift) + $signed(round_increment(128'(sa), shift, vxrm)));

        // Narrowing clips from 2*SEW
        OP_NCLIPU: begin
          shift = int'(b & 64'(wide_bits - 1));
          wide = (128'(zext(a, wide_bits)) >> shift) +
              round_increment(128'(zext(a, wide_bits)), shift, vxrm);
          if (wide > 128'((128'd1 << bits) - 1)) begin
            sat = 1;
            return (64'd1 << bits) - 1;
          end
          return wide[63:0];
        end
        OP_NCLIP: begin
          shift = int'(b & 64'(wide_bits - 1));
          swide = (128'($signed(sext(a, wide_bits))) >>> shift) +
              $signed(round_increment(128'($signed(sext(a, wide_bits))), shift, vxrm));
          return saturate(swide, limit_hi, limit_lo, sat);
        end

        // Zvbb bit manipulation
        OP_ANDN: return a & ~b;
        OP_ROL: return (shift == 0) ? ua : zext((ua << shift) | (ua >> (bits - shift)), bits);
        OP_ROR: return (shift == 0) ? ua : zext((ua >> shift) | (ua << (bits - shift)), bits);
        OP_WSLL: return ua << (b & 64'(wide_bits - 1));
        OP_BREV, OP_BREV8, OP_REV8, OP_CLZ, OP_CTZ, OP_CPOP_V: return bit_op(op, ua, bits);

        // Zvbc carry-less products of 64-bit elements
        OP_CLMUL, OP_CLMULH: begin
          wide = '0;
          for (int k = 0; k < 64; k++) begin
            if (ub[k]) wide = wide ^ (128'(ua) << k);
          end
          return (op == OP_CLMUL) ? wide[63:0] : wide[127:64];
        end

        default: return old;
      endcase
    endfunction

    // Bit and byte reversals and counts of one element
    protected function logic [63:0] bit_op(input op_e op, input logic [63:0] value, input int bits);
      logic [63:0] result;
      int count;
      result = '0;
      count = 0;
      case (op)
        OP_BREV: for (int k = 0; k < bits; k++) result[bits-1-k] = value[k];
        OP_BREV8: for (int k = 0; k < bits; k++) result[8*(k/8)+7-k%8] = value[k];
        OP_REV8: for (int k = 0; k < bits / 8; k++) result[8*(bits/8-1-k)+:8] = value[8*k+:8];
        OP_CLZ: begin
          while (count < bits && !value[bits-1-count]) count++;
          result = 64'(count);
        end
        OP_CTZ: begin
          while (count < bits && !value[count]) count++;
          result = 64'(count);
        end
        default: for (int k = 0; k < bits; k++) result = result + 64'(value[k]);
      endcase
      return result;
    endfunction

    protected function logic [63:0] saturate(input logic signed [127:0] value,
                                             input logic signed [127:0] limit_hi,
                                             input logic signed [127:0] limit_lo, output bit sat);
      sat = 0;
      if (value > limit_hi) begin
        sat = 1;
        return 64'(limit_hi);
      end
      if (value < limit_lo) begin
        sat = 1;
        return 64'(limit_lo);
      end
      return 64'(value);
    endfunction

    // FP element-wise operations
    protected function void exec_fp_elementwise(input dec_t d, input logic [63:0] fscalar,
                                                inout fflags_t flags);
      int sew_bits;
      int bytes;
      int vd_bytes;
      int vs2_bytes;
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] old;
      logic [63:0] result;
      fp_fmt_e fmt;
      fp_fmt_e wide_fmt;
      bit wide_op;

      sew_bits = 8 << ref_dec::sew_log2(vtype);
      bytes = 1 << ref_dec::sew_log2(vtype);
      fmt = fmt_of(sew_bits);
      wide_fmt = fmt_of(2 * sew_bits);
      vd_bytes = (d.vd == OPND_WIDE) ? 2 * bytes : bytes;
      vs2_bytes = (d.vs2 == OPND_WIDE) ? 2 * bytes : bytes;
      wide_op = (d.vd == OPND_WIDE);

      for (int i = vstart; i < vl; i++) begin
        if (d.op != OP_FMERGE && !active(d.vm, i)) continue;
        a   = (d.vs2 == OPND_NONE) ? '0 : read_elem(int'(d.vs2_reg), i, vs2_bytes);
        b   = (d.src == SRC_VV) ? read_elem(int'(d.vs1_reg), i, bytes) : fscalar;
        old = read_elem(int'(d.vd_reg), i, vd_bytes);

        if (d.vd == OPND_MASK) begin
          write_mask(int'(d.vd_reg), i, fp_mask_op(d.op, a, b, fmt, flags));
          continue;
        end

        case (d.op)
          OP_FADD: result = fp_add(a, fmt, b, fmt, 0, fmt, frm, flags);
          OP_FSUB: result = fp_add(a, fmt, b, fmt, 1, fmt, frm, flags);
          OP_FRSUB: result = fp_add(b, fmt, a, fmt, 1, fmt, frm, flags);
          OP_FWADD: result = fp_add(a, fmt, b, fmt, 0, wide_fmt, frm, flags);
          OP_FWSUB: result = fp_add(a, fmt, b, fmt, 1, wide_fmt, frm, flags);
          OP_FWADD_W: result = fp_add(a, wide_fmt, b, fmt, 0, wide_fmt, frm, flags);
          OP_FWSUB_W: result = fp_add(a, wide_fmt, b, fmt, 1, wide_fmt, frm, flags);
          OP_FMUL: result = fp_mul(a, b, fmt, fmt, frm, flags);
          OP_FWMUL: result = fp_mul(a, b, fmt, wide_fmt, frm, flags);
          OP_FDIV: result = fp_div(a, b, fmt, frm, flags);
          OP_FRDIV: result = fp_div(b, a, fmt, frm, flags);
          OP_FMIN: result = fp_minmax(a, b, fmt, 0, flags);
          OP_FMAX: result = fp_minmax(a, b, fmt, 1, flags);
          OP_FSGNJ: result = fp_sgnj(a, b, fmt, SGNJ_COPY);
          OP_FSGNJN: result = fp_sgnj(a, b, fmt, SGNJ_NEGATE);
          OP_FSGNJX: result = fp_sgnj(a, b, fmt, SGNJ_XOR);
          OP_FMERGE: result = read_mask(0, i) ? b : a;
          OP_FMV: result = b;
          OP_FMACC: result = fp_fma(b, a, old, fmt, fmt, 0, 0, frm, flags);
          OP_FNMACC: result = fp_fma(b, a, old, fmt, fmt, 1, 1, frm, flags);
          OP_FMSAC: result = fp_fma(b, a, old, fmt, fmt, 0, 1, frm, flags);
          OP_FNMSAC: result = fp_fma(b, a, old, fmt, fmt, 1, 0, frm, flags);
          OP_FMADD: result = fp_fma(b, old, a, fmt, fmt, 0, 0, frm, flags);
          OP_FNMADD: result = fp_fma(b, old, a, fmt, fmt, 1, 1, frm, flags);
          OP_FMSUB: result = fp_fma(b, old, a, fmt, fmt, 0, 1, frm, flags);
          OP_FNMSUB: result = fp_fma(b, old, a, fmt, fmt, 1, 0, frm, flags);
          OP_FWMACC: result = fp_fma(b, a, old, fmt, wide_fmt, 0, 0, frm, flags);
          OP_FWNMACC: result = fp_fma(b, a, old, fmt, wide_fmt, 1, 1, frm, flags);
          OP_FWMSAC: result = fp_fma(b, a, old, fmt, wide_fmt, 0, 1, frm, flags);
          OP_FWNMSAC: result = fp_fma(b, a, old, fmt, wide_fmt, 1, 0, frm, flags);
          OP_FSQRT: result = fp_sqrt(a, fmt, frm, flags);
          OP_FCLASS: result = 64'(fp_class(a, fmt));
          OP_FCVT_XU_F: result = fp_to_int(a, fmt, sew_bits, 0, frm, flags);
          OP_FCVT_X_F: result = fp_to_int(a, fmt, sew_bits, 1, frm, flags);
          OP_FCVT_RTZ_XU_F: result = fp_to_int(a, fmt, sew_bits, 0, RM_RTZ, flags);
          OP_FCVT_RTZ_X_F: result = fp_to_int(a, fmt, sew_bits, 1, RM_RTZ, flags);
          OP_FCVT_F_XU: result = int_to_fp(a, sew_bits, 0, fmt, frm, flags);
          OP_FCVT_F_X: result = int_to_fp(a, sew_bits, 1, fmt, frm, flags);
          OP_FWCVT_XU_F: result = fp_to_int(a, fmt, 2 * sew_bits, 0, frm, flags);
          OP_FWCVT_X_F: result = fp_to_int(a, fmt, 2 * sew_bits, 1, frm, flags);
          OP_FWCVT_RTZ_XU_F: result = fp_to_int(a, fmt, 2 * sew_bits, 0, RM_RTZ, flags);
          OP_FWCVT_RTZ_X_F: result = fp_to_int(a, fmt, 2 * sew_bits, 1, RM_RTZ, flags);
          OP_FWCVT_F_XU: result = int_to_fp(a, sew_bits, 0, wide_fmt, frm, flags);
          OP_FWCVT_F_X: result = int_to_fp(a, sew_bits, 1, wide_fmt, frm, flags);
          OP_FWCVT_F_F: result = fp_convert(a, fmt, wide_fmt, frm, flags);
          OP_FNCVT_XU_F: result = fp_to_int(a, wide_fmt, sew_bits, 0, frm, flags);
          OP_FNCVT_X_F: result = fp_to_int(a, wide_fmt, sew_bits, 1, frm, flags);
          OP_FNCVT_RTZ_XU_F: result = fp_to_int(a, wide_fmt, sew_bits, 0, RM_RTZ, flags);
          OP_FNCVT_RTZ_X_F: result = fp_to_int(a, wide_fmt, sew_bits, 1, RM_RTZ, flags);
          OP_FNCVT_F_XU: result = int_to_fp(a, 2 * sew_bits, 0, fmt, frm, flags);
          OP_FNCVT_F_X: result = int_to_fp(a, 2 * sew_bits, 1, fmt, frm, flags);
          OP_FNCVT_F_F: result = fp_convert(a, wide_fmt, fmt, frm, flags);
          OP_FNCVT_ROD_F_F: result = fp_convert(a, wide_fmt, fmt, RM_ROD, flags);
          OP_FREC7: result = fp_rec7(a, fmt, frm, flags);
          OP_FWCVTBF16_F_F: result = fp_convert(a, REF_FMT_BF16, FMT_F32, frm, flags);
          OP_FNCVTBF16_F_F: result = fp_convert(a, FMT_F32, REF_FMT_BF16, frm, flags);
          OP_FWMACCBF16: result = fp_fma(b, a, old, REF_FMT_BF16, FMT_F32, 0, 0, frm, flags);
          default: result = fp_rsqrt7(a, fmt, flags);
        endcase
        if (wide_op) write_elem(int'(d.vd_reg), i, vd_bytes, result);
        else write_elem(int'(d.vd_reg), i, bytes, result);
      end
    endfunction

    protected function bit fp_mask_op(input op_e op, input logic [63:0] a, input logic [63:0] b,
                                      input fp_fmt_e fmt, inout fflags_t flags);
      case (op)
        OP_MFEQ: return fp_compare(a, b, fmt, CMP_EQ, flags);
        OP_MFNE: return !fp_compare(a, b, fmt, CMP_EQ, flags);
        OP_MFLT: return fp_compare(a, b, fmt, CMP_LT, flags);
        OP_MFLE: return fp_compare(a, b, fmt, CMP_LE, flags);
        OP_MFGT: return fp_compare(b, a, fmt, CMP_LT, flags);
        default: return fp_compare(b, a, fmt, CMP_LE, flags);
      endcase
    endfunction

  endclass

endpackage

// Operand groups and legality rules

module spw_legality
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_isa_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic [31:0] insn_i,
    // The check reads only the fields of the shape and vtype that constrain an encoding
    /* verilator lint_off UNUSEDSIGNAL */
    input insn_shape_t shape_i,
    input vtype_t vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input vl_t vl_i,
    input vl_t vstart_i,
    input rm_e frm_i,
    output logic legal_o,
    output opnd_t vd_o,
    output opnd_t vs1_o,
    output opnd_t vs2_o,
    output vl_t evl_o
);

  localparam logic signed [3:0] EmulMin = -4'sd3;
  localparam logic signed [3:0] EmulMax = 4'sd3;
  localparam int unsigned VlenbLog2 = $clog2(VLENB);

  logic [1:0] sew;
  logic signed [3:0] lmul;
  logic vm;
  logic [2:0] fields;
  logic [3:0] nreg;
  logic nreg_ok;
  logic vd_ok;
  logic vs1_ok;
  logic vs2_ok;
  logic overlap_ok;
  logic v0_ok;
  logic vm_ok;
  logic rm_ok;
  logic egs_ok;
  vl_t egs_mask;

  assign sew = vtype_i.vsew[1:0];
  assign vm = insn_i[INSN_VM_BIT];
  assign fields = shape_i.nf;

  // Decode vlmul as a signed log2
  always_comb begin
    unique case (vtype_i.vlmul)
      LMUL_2:  lmul = 4'sd1;
      LMUL_4:  lmul = 4'sd2;
      LMUL_8:  lmul = 4'sd3;
      LMUL_F8: lmul = -4'sd3;
      LMUL_F4: lmul = -4'sd2;
      LMUL_F2: lmul = -4'sd1;
      default: lmul = 4'sd0;
    endcase
  end

  // Register count of whole-register moves and accesses
  always_comb begin
    if (shape_i.whole_move) begin
      nreg = 4'(insn_i[17:15]) + 4'd1;
      nreg_ok = (insn_i[19:15] == 5'd0) || (insn_i[19:15] == 5'd1) || (insn_i[19:15] == 5'd3)
                || (insn_i[19:15] == 5'd7);
    end else begin
      nreg = 4'(fields) + 4'd1;
      nreg_ok = (fields == 3'd0) || (fields == 3'd1) || (fields == 3'd3) || (fields == 3'd7);
    end
  end

  // Resolve one operand against vtype, flagging an illegal group
  function automatic opnd_t resolve(input opnd_shape_e shape, input vreg_t base, output logic ok);
    opnd_t opnd;
    logic signed [4:0] emul;
    logic [4:0] eew;
    logic [4:0] per_field;
    logic [6:0] total;
    opnd = '0;
    ok = 1'b1;
    emul = 5'(lmul);
    eew = 5'(sew);
    opnd.valid = (shape != SHAPE_NONE);
    opnd.base = base;
    unique case (shape)
      SHAPE_WIDE: begin
        emul = 5'(lmul) + 5'sd1;
        eew  = 5'(sew) + 5'd1;
      end
      // Mask loads and stores move bytes, so the sequencer counts their groups at EEW 8
      SHAPE_MASK: begin
        opnd.mask = 1'b1;
        emul = '0;
        eew  = shape_i.is_mem ? 5'(shape_i.mem_eew) : 5'(sew);
      end
      SHAPE_ELEM0: emul = '0;
      SHAPE_WIDE_ELEM0: begin
        emul = '0;
        eew  = 5'(sew) + 5'd1;
      end
      SHAPE_EXT: begin
        emul = 5'(lmul) - 5'(shape_i.ext_log);
        eew  = 5'(sew) - 5'(shape_i.ext_log);
        ok   = (sew >= shape_i.ext_log);
      end
      SHAPE_EI16: begin
        emul = 5'(lmul) + 5'sd1 - 5'(sew);
        eew  = 5'd1;
      end
      SHAPE_MEM, SHAPE_INDEX: begin
        emul = 5'(lmul) + 5'(shape_i.mem_eew) - 5'(sew);
        eew  = 5'(shape_i.mem_eew);
      end
      SHAPE_WHOLE: begin
        emul = (nreg == 4'd8) ? 5'sd3 : (nreg == 4'd4) ? 5'sd2 : (nreg == 4'd2) ? 5'sd1 : 5'sd0;
        eew  = shape_i.is_mem ? 5'(shape_i.mem_eew) : 5'(sew);
        ok   = nreg_ok;
      end
      default: begin
        emul = 5'(lmul);
        eew  = 5'(sew);
      end
    endcase

    // Range of EEW and EMUL
    if (eew > 5'd3 || emul > 5'(EmulMax) || emul < 5'(EmulMin)) begin
      ok = 1'b0;
    end
    opnd.eew = ew_e'(eew[1:0]);
    opnd.emul_log2 = emul[3:0];

    // Registers touched, counting every field of a segment
    per_field = (emul > 5'sd0) ? (5'd1 << emul[1:0]) : 5'd1;
    total = (shape == SHAPE_MEM || (shape == SHAPE_SEW && shape_i.is_mem)) ?
            7'(per_field) * (7'(fields) + 7'd1) : 7'(per_field);
    if (total > 7'd8 || 7'(base) + total > 7'd32) begin
      ok = 1'b0;
    end
    opnd.regs = total[3:0];

    // Alignment of the group base
    if (emul > 5'sd0 && (base & 5'(per_field - 5'd1)) != '0) begin
      ok = 1'b0;
    end
    if (!opnd.valid) begin
      ok = 1'b1;
    end
    return opnd;
  endfunction

  always_comb begin
    vd_o  = resolve(shape_i.vd_shape, insn_i[11:7], vd_ok);
    vs1_o = resolve(shape_i.vs1_shape, insn_i[19:15], vs1_ok);
    vs2_o = resolve(shape_i.vs2_shape, insn_i[24:20], vs2_ok);
  end

  // Width of an operand for the overlap rules, masks counting as the narrowest
  function automatic logic [2:0] overlap_width(input logic mask, input ew_e eew);
    return mask ? 3'd0 : 3'(eew) + 3'd1;
  endfunction

  // Check one destination and source pair, where the destination EMUL only counts as registers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pair_ok(input opnd_t dst, input opnd_t src, input logic forbid);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [5:0] dst_end;
    logic [5:0] src_end;
    logic overlap;
    logic ok;
    dst_end = 6'(dst.base) + 6'(dst.regs);
    src_end = 6'(src.base) + 6'(src.regs);
    overlap = (6'(dst.base) < src_end) && (6'(src.base) < dst_end);
    ok = 1'b1;
    if (dst.valid && src.valid && overlap) begin
      if (shape_i.no_overlap || forbid) begin
        ok = 1'b0;
      end else if (shape_i.overlap_free) begin
        ok = 1'b1;
      end else if (overlap_width(dst.mask, dst.eew) < overlap_width(src.mask, src.eew)) begin
        ok = (dst.base == src.base);
      end else if (overlap_width(dst.mask, dst.eew) > overlap_width(src.mask, src.eew)) begin
        ok = !src.emul_log2[3] && (src_end == dst_end) && (src.base > dst.base);
      end
    end
    return ok;
  endfunction

  assign overlap_ok = shape_i.is_store
      || (pair_ok(vd_o, vs1_o, 1'b0) && pair_ok(vd_o, vs2_o, shape_i.vs2_no_overlap));
  assign v0_ok = vm || shape_i.v0_exempt || !vd_o.valid || (vd_o.base != '0);
  assign rm_ok = !shape_i.uses_rm || (frm_i <= RM_RMM);

  // Check vl and vstart against the element group size
  assign egs_mask = (vl_t'(1) << shape_i.egs_log2) - vl_t'(1);
  assign egs_ok = ((vl_i | vstart_i) & egs_mask) == '0;

  // Check the vm bit
  always_comb begin
    unique case (shape_i.vm_rule)
      VM_ZERO: vm_ok = !vm;
      VM_ONE:  vm_ok = vm;
      default: vm_ok = 1'b1;
    endcase
  end

  assign legal_o = shape_i.known
                   && !(shape_i.needs_vtype && vtype_i.vill)
                   && shape_i.sew_ok[sew]
                   && vm_ok
                   && !(shape_i.vs2_zero && insn_i[24:20] != '0)
                   && !(shape_i.vstart_zero && vstart_i != '0)
                   && rm_ok
                   && egs_ok
                   && vd_ok
                   && vs1_ok
                   && vs2_ok
                   && overlap_ok
                   && v0_ok;

  // Effective length of the class
  always_comb begin
    if (shape_i.is_mem && shape_i.mem_mode == MEM_WHOLE) begin
      evl_o = vl_t'(nreg) << (VlenbLog2 - 32'(shape_i.mem_eew));
    end else if (shape_i.is_mem && shape_i.mem_mode == MEM_MASK) begin
      evl_o = (vl_i + vl_t'(7)) >> 3;
    end else if (shape_i.whole_move) begin
      evl_o = vl_t'(nreg) << (VlenbLog2 - 32'(sew));
    end else begin
      evl_o = vl_i;
    end
  end

`ifndef SYNTHESIS
  // Check that a legal instruction has groups that fit the register file
  always_comb begin
    if (legal_o) begin
      legal_groups_fit :
      assert (
          (!vd_o.valid || (vd_o.regs <= 4'd8 && 6'(vd_o.base) + 6'(vd_o.regs) <= 6'd32))
          && (!vs2_o.valid || (vs2_o.regs <= 4'd8 && 6'(vs2_o.base) + 6'(vs2_o.regs) <= 6'd32)));
      legal_evl_range : assert (evl_o <= vl_t'(VLMAX_MAX));
    end
  end

  // Check that a BF16 operation passes only at SEW 16
  always_comb begin
    if (legal_o && (((shape_i.unit == UNIT_FMA) && (shape_i.op == uop_code_t'(FMA_WMACC_BF16)))
                    || ((shape_i.unit == UNIT_FPU) && (shape_i.op == uop_code_t'(FPU_CVT_BF16)))))
    begin
      legal_bf16_sew : assert (sew == 2'(EW16));
    end
  end

  // Check that an element-group operation passes only at SEW 32, or 64 for SHA-2
  always_comb begin
    if (legal_o && (shape_i.unit == UNIT_XLANE) && (shape_i.op >= uop_code_t'(XLN_AESEF_VV))) begin
      legal_crypto_sew :
      assert ((sew == 2'(EW32)) || ((sew == 2'(EW64)) && (shape_i.op >= uop_code_t'(XLN_SHA2MS))
                                    && (shape_i.op <= uop_code_t'(XLN_SHA2CL))));
    end
  end

  // Check that a carry-less multiply passes only at SEW 64
  always_comb begin
    if (legal_o && (shape_i.unit == UNIT_INT)
        && ((shape_i.op == uop_code_t'(INT_CLMUL)) || (shape_i.op == uop_code_t'(INT_CLMULH))))
    begin
      legal_clmul_sew : assert (sew == 2'(EW64));
    end
  end
`endif

endmodule

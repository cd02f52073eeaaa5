// Decode stage of dispatch

module spw_decode_stage
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_isa_pkg::*;
  import spw_dispatch_pkg::*;
(
    input issue_t issue_i,

    // Speculative state
    input vtype_t vtype_i,
    input vl_t vl_i,
    input vl_t vstart_i,
    input rm_e frm_i,
    input logic [1:0] vxrm_i,

    // Forwarded CSR access, checked by the CSR file
    output csr_access_t csr_o,
    input logic csr_legal_i,
    input xlen_t csr_rdata_i,

    // Verdicts, also probed by the unit testbench
    output logic legal_o,
    output logic supported_o,

    output dec_insn_t decoded_o
);

  localparam int unsigned VlenbLog2 = $clog2(VLENB);

  logic [31:0] insn;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic vm;
  insn_shape_t shape;
  logic shape_legal;
  opnd_t vd;
  opnd_t vs1;
  opnd_t vs2;
  vl_t evl;
  logic vset_legal;
  vtype_t vset_vtype;
  vl_t vset_vl;
  logic is_vset;
  logic is_csr;
  logic [1:0] sew;
  logic lanes;
  logic lane_reads;
  logic elem0_write;
  logic part_write;
  logic mask_load_bytes;
  layout_e vd_layout;
  layout_req_t layout;
  logic copy_vs2;
  logic copy_vs1;
  logic share_vs1;
  xlen_t scalar;
  fp_fmt_e scalar_fmt;
  logic bf16_scalar;

  assign insn = issue_i.insn;
  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign vm = insn[INSN_VM_BIT];
  assign sew = vtype_i.vsew[1:0];

  spw_decode u_decode (
      .insn_i (insn),
      .shape_o(shape)
  );

  spw_legality u_legality (
      .insn_i(insn),
      .shape_i(shape),
      .vtype_i(vtype_i),
      .vl_i(vl_i),
      .vstart_i(vstart_i),
      .frm_i(frm_i),
      .legal_o(shape_legal),
      .vd_o(vd),
      .vs1_o(vs1),
      .vs2_o(vs2),
      .evl_o(evl)
  );

  spw_vset_exec u_vset_exec (
      .insn_i(insn),
      .rs1_value_i(issue_i.rs1),
      .rs2_value_i(issue_i.rs2),
      .vl_i(vl_i),
      .legal_o(vset_legal),
      .vtype_o(vset_vtype),
      .vl_o(vset_vl)
  );

  // Forwarded CSR instructions
  assign is_vset = (opcode == OPC_OP_V) && (funct3 == OPCFG);
  assign is_csr = (opcode == OPC_SYSTEM);
  assign csr_o.addr = insn[31:20];
  assign csr_o.funct3 = funct3;
  assign csr_o.writes = (funct3[1:0] == 2'b01) || (insn[19:15] != '0);
  assign csr_o.operand = funct3[2] ? xlen_t'(insn[19:15]) : issue_i.rs1;

  assign legal_o = is_vset ? vset_legal : is_csr ? csr_legal_i : shape_legal;
  assign supported_o = is_vset || is_csr || shape.supported;

  // Scalar operand, NaN-box checked at SEW
  // A BF16 scalar is picked by the opcode, since at SEW 16 the FP16 substitute 0x7E00 would read
  // as the BF16 number +2^125 instead of the BF16 canonical NaN.
  assign bf16_scalar = (insn[31:26] == F6_VFWMACCBF16);

  always_comb begin
    unique case (sew)
      2'd1: scalar_fmt = FMT_F16;
      2'd2: scalar_fmt = FMT_F32;
      default: scalar_fmt = FMT_F64;
    endcase
    unique case (shape.scalar_src)
      SCALAR_X: scalar = issue_i.rs1;
      SCALAR_F:
      scalar = bf16_scalar ? unbox_scalar_bf16(issue_i.frs1) :
          unbox_scalar(issue_i.frs1, scalar_fmt);
      SCALAR_SIMM: scalar = xlen_t'($signed(insn[19:15]));
      SCALAR_UIMM: scalar = xlen_t'(insn[19:15]);
      SCALAR_UIMM6: scalar = xlen_t'({insn[26], insn[19:15]});
      default: scalar = '0;
    endcase
  end

  // Convert a resolved operand for the sequencer
  function automatic vopnd_t seq_opnd(input logic valid, input vreg_t base, input ew_e eew,
                                      input logic mask, input logic signed [3:0] emul_log2);
    vopnd_t result;
    result.valid = valid;
    result.base = preg_t'(base);
    result.eew = eew;
    result.mask_layout = mask;
    result.emul_log2 = (emul_log2 <= 4'sd0) ? 2'd0 : emul_log2[1:0];
    return result;
  endfunction

  // Layout an operand is read or written in
  function automatic layout_e opnd_layout(input logic mask, input ew_e eew);
    return mask ? LAYOUT_MASK : ew_layout(eew);
  endfunction

  // Mark every register of an operand with a wanted layout
  function automatic layout_req_t want_group(input layout_req_t req, input logic valid,
                                             input vreg_t base, input logic [3:0] regs,
                                             input layout_e wanted);
    layout_req_t result;
    vreg_mask_t  group;
    result = req;
    group  = group_mask(base, regs);
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      if (valid && group[r]) begin
        result.want[r] = 1'b1;
        result.want_layout[r] = wanted;
      end
    end
    return result;
  endfunction

  assign lanes = (shape.unit == UNIT_FMA) || (shape.unit == UNIT_FPU) || (shape.unit == UNIT_INT);
  assign elem0_write = (shape.unit == UNIT_XLANE)
      && (shape.vd_shape == SHAPE_ELEM0 || shape.vd_shape == SHAPE_WIDE_ELEM0);

  // A slide up keeps the elements below its offset and a compress those past the packed ones
  assign part_write = elem0_write || ((shape.unit == UNIT_XLANE)
      && (shape.op == XLN_SLIDEUP || shape.op == XLN_COMPRESS));

  // The permute, reduction and crypto units read every operand in its own layout, as the lanes
  // do, and the fold of a split reduction reads its source group and v0 in the lanes. The codes
  // from XLN_RED_SUM up cover the reductions and the element-group operations.
  assign lane_reads = lanes || ((shape.unit == UNIT_XLANE)
      && (((shape.op >= uop_code_t'(XLN_SLIDEUP)) && (shape.op <= uop_code_t'(XLN_MSOF)))
          || (shape.op >= uop_code_t'(XLN_RED_SUM))));

  // A lane byte of the mask layout holds four register bytes, so the LSU cannot keep a prestart
  // or tail byte that shares one with the body. Load such a vlm.v in the e8 layout instead. An
  // unaligned base does the same to the bytes beside a fault or an error beat.
  assign mask_load_bytes = shape.is_mem && !shape.is_store && (shape.mem_mode == MEM_MASK)
                           && (evl[1:0] != '0 || vstart_i[1:0] != '0 || issue_i.rs1[1:0] != '0);
  assign vd_layout = mask_load_bytes ? LAYOUT_E8 : opnd_layout(vd.mask, vd.eew);

  // Fixed uses a source group disagrees with
  function automatic logic fixed_conflict(input vreg_mask_t want, input layout_table_t want_layout,
                                          input logic valid, input vreg_t base,
                                          input logic [3:0] regs, input layout_e wanted);
    vreg_mask_t group;
    logic conflict;
    group = group_mask(base, regs);
    conflict = 1'b0;
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      if (valid && group[r] && want[r] && want_layout[r] != wanted) begin
        conflict = 1'b1;
      end
    end
    return conflict;
  endfunction

  // Collect the layout needs of the instruction
  always_comb begin
    logic masked_write;
    logic [VL_W:0] reg_first;
    logic [VL_W:0] reg_end;
    logic [3:0] shift;
    layout_e vs1_layout;
    layout_e vs2_layout;
    logic vs1_fixed;
    logic vs2_fixed;
    logic sources_differ;
    logic sources_same;
    logic index_overlap;
    layout_e index_shared_layout;
    layout = '0;
    copy_vs1 = 1'b0;
    copy_vs2 = 1'b0;
    share_vs1 = 1'b0;
    vs1_layout = opnd_layout(vs1.mask, vs1.eew);
    vs2_layout = opnd_layout(vs2.mask, vs2.eew);
    reg_first = '0;
    reg_end = '0;
    masked_write = !vm && (shape.vm_rule != VM_ZERO);
    index_overlap = vd.valid && vs2.valid &&
        ((group_mask(vd.base, vd.regs) & group_mask(vs2.base, vs2.regs)) != '0);
    index_shared_layout = shape.is_store ? opnd_layout(vd.mask, vd.eew) : vd_layout;
    shift = vd.mask ? 4'(VlenbLog2 + 3) : 4'(VlenbLog2) - 4'(vd.eew);

    // Registers of the destination that are only partly written
    if (lane_reads || elem0_write || (shape.whole_move && vstart_i != '0)) begin
      for (int unsigned k = 0; k < MAX_LMUL; k++) begin
        reg_first = (VL_W + 1)'(k) << shift;
        reg_end   = (VL_W + 1)'(k + 1) << shift;
        if (vd.valid && k < 32'(vd.regs)
            && (part_write || masked_write || vd.emul_log2[3]
                || (VL_W + 1)'(vstart_i) > reg_first || (VL_W + 1)'(evl) < reg_end)) begin
          layout.want[vd.base+vreg_t'(k)] = 1'b1;
          layout.want_layout[vd.base+vreg_t'(k)] = shape.whole_move ? ew_layout(ew_e'(sew)) :
              opnd_layout(vd.mask, vd.eew);
        end
      end
    end

    // Loads always write their destination in its own layout
    if (shape.is_mem && !shape.is_store) begin
      layout = want_group(layout, vd.valid, vd.base, vd.regs, vd_layout);
    end

    // Read every index register in one layout
    // The LSU unstripes the whole index group with the tag of its first register, so the group
    // is made uniform. Where it overlaps the data group, it takes the data group's layout to
    // avoid wanting two layouts of one register.
    if (shape.is_mem && (shape.vs2_shape == SHAPE_INDEX)) begin
      layout = want_group(layout, vs2.valid, vs2.base, vs2.regs,
                          index_overlap ? index_shared_layout : vs2_layout);
    end

    // Lane uses that stay in place: v0 as a mask and the accumulator
    if (lane_reads) begin
      if (!vm) begin
        layout.want[0] = 1'b1;
        layout.want_layout[0] = LAYOUT_MASK;
      end
      if (shape.vd_is_src) begin
        layout = want_group(layout, vd.valid, vd.base, vd.regs, opnd_layout(vd.mask, vd.eew));
      end
    end

    // Copy a source group that clashes with a fixed use. Of two clashing sources the smaller one
    // moves, and identical sources share one copy.
    vs2_fixed =
        fixed_conflict(layout.want, layout.want_layout, vs2.valid, vs2.base, vs2.regs, vs2_layout);
    vs1_fixed =
        fixed_conflict(layout.want, layout.want_layout, vs1.valid, vs1.base, vs1.regs, vs1_layout);
    sources_differ = vs1.valid && vs2.valid && (vs1_layout != vs2_layout) &&
        ((group_mask(vs1.base, vs1.regs) & group_mask(vs2.base, vs2.regs)) != '0);
    sources_same = vs1.valid && vs2.valid && (vs1_layout == vs2_layout)
        && (vs1.base == vs2.base) && (vs1.regs == vs2.regs);
    if (lane_reads) begin
      copy_vs2  = vs2_fixed || (sources_differ && !vs1_fixed && (vs2.regs < vs1.regs));
      copy_vs1  = vs1_fixed || (sources_differ && !copy_vs2);
      share_vs1 = sources_same && copy_vs2;
    end

    if (copy_vs2) begin
      layout.copy[0] = '{valid: 1'b1, base: vs2.base, regs: vs2.regs, layout: vs2_layout};
    end
    if (copy_vs1 && !share_vs1) begin
      layout.copy[1] = '{valid: 1'b1, base: vs1.base, regs: vs1.regs, layout: vs1_layout};
    end
    layout.copy_total = COPY_COUNT_W'(layout.copy[0].regs) + COPY_COUNT_W'(layout.copy[1].regs);

    // Lane sources read in place
    if (lane_reads) begin
      layout = want_group(layout, vs1.valid && !copy_vs1, vs1.base, vs1.regs, vs1_layout);
      layout = want_group(layout, vs2.valid && !copy_vs2, vs2.base, vs2.regs, vs2_layout);
    end

    // Whole-register moves copy the tag unless they resume mid-group
    if (shape.whole_move && vstart_i != '0) begin
      layout = want_group(layout, vs2.valid, vs2.base, vs2.regs, ew_layout(ew_e'(sew)));
    end

    // Store data and whole-register sources must share one layout
    if (shape.is_store || shape.whole_move) begin
      layout.uniform = shape.is_store ?
          group_mask(vd.base, vd.regs) : (vstart_i == '0) ? group_mask(vs2.base, vs2.regs) : '0;
      layout.uniform_base = shape.is_store ? vd.base : vs2.base;
      layout.uniform_layout = shape.is_store ? opnd_layout(vd.mask, vd.eew) : ew_layout(ew_e'(sew));
    end

    // Destination tag after the instruction
    if (vd.valid && !shape.is_store) begin
      layout.dst = group_mask(vd.base, vd.regs);
      layout.dst_base = vd.base;
      layout.dst_regs = vd.regs;
      layout.dst_layout = shape.whole_move ? ew_layout(ew_e'(sew)) : vd_layout;

      // A masked reduction into v0 keeps v0 in the mask layout, in which its mask is read, and
      // the reduction unit writes element 0 in that layout
      if (lane_reads && !vm && vd.base == '0) begin
        layout.dst_layout = LAYOUT_MASK;
      end
      layout.dst_copy = shape.whole_move && (vstart_i == '0);
    end
  end

  // Assemble the decoded instruction
  always_comb begin
    decoded_o = '0;
    decoded_o.tag = issue_i.tag;
    decoded_o.insn = insn;

    if (is_vset) begin
      decoded_o.kind = vset_legal ? KIND_VSET : KIND_ILLEGAL;
      decoded_o.result_valid = 1'b1;
      decoded_o.result = xlen_t'(vset_vl);
      decoded_o.new_vtype = vset_vtype;
    end else if (is_csr) begin
      decoded_o.kind = csr_legal_i ? KIND_CSR : KIND_ILLEGAL;
      decoded_o.result_valid = 1'b1;
      decoded_o.result = csr_rdata_i;
    end else begin
      decoded_o.kind = (shape_legal && shape.supported) ? KIND_SEQ : KIND_ILLEGAL;
    end
    decoded_o.is_mem = shape.is_mem;
    decoded_o.wait_scalar = shape.wait_scalar;

    decoded_o.vinsn.unit = shape.unit;
    decoded_o.vinsn.op = shape.op;
    decoded_o.vinsn.vd = seq_opnd(vd.valid, vd.base, vd.eew, vd.mask, vd.emul_log2);
    decoded_o.vinsn.vs1 = seq_opnd(vs1.valid, vs1.base, vs1.eew, vs1.mask, vs1.emul_log2);
    decoded_o.vinsn.vs2 = seq_opnd(vs2.valid, vs2.base, vs2.eew, vs2.mask, vs2.emul_log2);
    if (copy_vs2) begin
      decoded_o.vinsn.vs2.base = scratch_base(0);
    end
    if (copy_vs1) begin
      decoded_o.vinsn.vs1.base = share_vs1 ? scratch_base(0) : scratch_base(1);
    end
    decoded_o.vinsn.vd_is_src = shape.vd_is_src;
    decoded_o.vinsn.vm = vm;
    decoded_o.vinsn.scalar_op = (shape.scalar_src != SCALAR_NONE);
    decoded_o.vinsn.scalar = scalar;
    decoded_o.vinsn.sew = ew_e'(sew);
    decoded_o.vinsn.wide_dst = (shape.vd_shape == SHAPE_WIDE) || (shape.vd_shape == SHAPE_WIDE_ELEM0);
    decoded_o.vinsn.wide_vs2 = (shape.vs2_shape == SHAPE_WIDE) && (shape.vd_shape == SHAPE_WIDE);
    decoded_o.vinsn.narrow = (shape.vs2_shape == SHAPE_WIDE) && (shape.vd_shape != SHAPE_WIDE);
    decoded_o.vinsn.ext_ratio = (shape.vs2_shape == SHAPE_EXT) ? shape.ext_log : 2'd0;
    decoded_o.vinsn.mask_dst = (shape.vd_shape == SHAPE_MASK) && !shape.is_mem;
    decoded_o.vinsn.nf = (shape.is_mem && (shape.mem_mode != MEM_WHOLE)) ? shape.nf : 3'd0;
    decoded_o.vinsn.vl = vl_i;
    decoded_o.vinsn.vlmax = vtype_i.vlmul[2] ?
        vl_t'(VLENB >> (32'(sew) + 32'(4'd8 - 4'(vtype_i.vlmul)))) :
        vl_t'((VLENB << vtype_i.vlmul[1:0]) >> sew);
    decoded_o.vinsn.vstart = vstart_i;
    decoded_o.vinsn.evl = evl;
    decoded_o.vinsn.frm = frm_i;
    decoded_o.vinsn.vxrm = vxrm_i;

    decoded_o.mem.tag = issue_i.tag;
    decoded_o.mem.is_store = shape.is_store;
    decoded_o.mem.mode = shape.mem_mode;
    decoded_o.mem.eew = ew_e'(shape.mem_eew);
    decoded_o.mem.sew = ew_e'(sew);
    decoded_o.mem.nf = shape.nf;
    decoded_o.mem.emul_log2 = seq_opnd(vd.valid, vd.base, vd.eew, vd.mask, vd.emul_log2).emul_log2;
    decoded_o.mem.vm = vm;
    decoded_o.mem.vd = vd.base;
    decoded_o.mem.vs2 = vs2.base;
    decoded_o.mem.base = issue_i.rs1;
    decoded_o.mem.stride = issue_i.rs2;
    decoded_o.mem.evl = evl;
    decoded_o.mem.vstart = vstart_i;

    if (decoded_o.kind == KIND_SEQ) begin
      decoded_o.layout = layout;
    end
  end

`ifndef SYNTHESIS
  // Check that only legal, executed instructions reach the sequencer
  always_comb begin
    if (decoded_o.kind == KIND_SEQ) begin
      seq_is_legal : assert (shape_legal && shape.supported && !is_vset && !is_csr);
    end
  end
`endif

endmodule

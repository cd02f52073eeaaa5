// vsetvl, vsetvli and vsetivli

module spw_vset_exec
  import spw_pkg::*;
  import spw_isa_pkg::*;
(
    // Opcode and funct3 are matched by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] insn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input xlen_t rs1_value_i,
    input xlen_t rs2_value_i,
    input vl_t vl_i,
    output logic legal_o,
    output vtype_t vtype_o,
    output vl_t vl_o
);

  localparam int unsigned VlenbLog2 = $clog2(VLENB);

  xlen_t requested;
  xlen_t avl;
  logic supported;
  logic [3:0] vlmax_log2;
  vl_t vlmax;
  logic avl_above;

  // Select the vtype source of the form
  always_comb begin
    legal_o = 1'b1;
    if (!insn_i[31]) begin
      requested = xlen_t'(insn_i[30:20]);
    end else if (insn_i[31:30] == VSET_VSETIVLI) begin
      requested = xlen_t'(insn_i[29:20]);
    end else begin
      requested = rs2_value_i;
      legal_o   = (insn_i[29:25] == '0);
    end
  end

  // Check every vtype bit
  always_comb begin
    supported = !requested[VTYPE_VILL_BIT]
                && (requested[VTYPE_VILL_BIT-1:8] == '0)
                && !requested[VTYPE_VSEW_LSB+2]
                && (requested[VTYPE_VLMUL_LSB+:3] != LMUL_RSVD);
    unique case (requested[VTYPE_VLMUL_LSB+:3])
      LMUL_F8: supported = supported && (requested[VTYPE_VSEW_LSB+:2] == 2'd0);
      LMUL_F4: supported = supported && (requested[VTYPE_VSEW_LSB+:2] <= 2'd1);
      LMUL_F2: supported = supported && (requested[VTYPE_VSEW_LSB+:2] <= 2'd2);
      default: supported = supported;
    endcase
  end

  // VLMAX = VLEN / SEW * LMUL as a power of two
  always_comb begin
    vlmax_log2 = 4'(VlenbLog2) + 4'($signed(requested[VTYPE_VLMUL_LSB+:3])) -
        4'(requested[VTYPE_VSEW_LSB+:2]);
    vlmax = vl_t'(1) << vlmax_log2;
  end

  // Pick the AVL of the rs1 and rd fields
  always_comb begin
    if (insn_i[31:30] == VSET_VSETIVLI) begin
      avl = xlen_t'(insn_i[19:15]);
    end else if (insn_i[19:15] != '0) begin
      avl = rs1_value_i;
    end else if (insn_i[11:7] != '0) begin
      avl = '1;
    end else begin
      avl = xlen_t'(vl_i);
    end
  end

  assign avl_above = (avl[XLEN-1:VL_W] != '0) || (avl[VL_W-1:0] > vlmax);

  always_comb begin
    vtype_o = '0;
    vl_o = '0;
    if (supported) begin
      vtype_o.vma = requested[VTYPE_VMA_BIT];
      vtype_o.vta = requested[VTYPE_VTA_BIT];
      vtype_o.vsew = requested[VTYPE_VSEW_LSB+:3];
      vtype_o.vlmul = lmul_e'(requested[VTYPE_VLMUL_LSB+:3]);
      vl_o = avl_above ? vlmax : avl[VL_W-1:0];
    end else begin
      vtype_o.vill = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Check the result against VLMAX and vill
  always_comb begin
    if (supported) begin
      vl_within_vlmax : assert (vl_o <= vlmax && vlmax <= vl_t'(VLMAX_MAX));
    end else begin
      vill_gives_zero : assert (vl_o == '0 && vtype_o.vill);
    end
  end
`endif

endmodule

// Vector instruction decoder

module spw_decode
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_isa_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic [31:0] insn_i,
    output insn_shape_t shape_o
);

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic [4:0] vs1_field;
  logic [4:0] vs2_field;
  logic vm;
  logic mew;
  logic [1:0] mop;
  logic [2:0] width;
  logic is_vv;
  logic is_vx;
  logic is_vi;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct6 = insn_i[31:26];
  assign vs1_field = insn_i[19:15];
  assign vs2_field = insn_i[24:20];
  assign vm = insn_i[INSN_VM_BIT];
  assign mew = insn_i[INSN_MEW_BIT];
  assign mop = insn_i[27:26];
  assign width = insn_i[14:12];
  assign is_vv = (funct3 == OPIVV) || (funct3 == OPMVV) || (funct3 == OPFVV);
  assign is_vx = (funct3 == OPIVX) || (funct3 == OPMVX);
  assign is_vi = (funct3 == OPIVI);

  // Set the common fields of an element-wise operation
  function automatic insn_shape_t elementwise(input unit_e unit, input uop_code_t op,
                                              input logic supported, input logic vector_vs1,
                                              input scalar_src_e scalar_src);
    insn_shape_t shape;
    shape = '0;
    shape.known = 1'b1;
    shape.supported = supported;
    shape.unit = unit;
    shape.op = op;
    shape.vd_shape = SHAPE_SEW;
    shape.vs2_shape = SHAPE_SEW;
    shape.vs1_shape = vector_vs1 ? SHAPE_SEW : SHAPE_NONE;
    shape.scalar_src = vector_vs1 ? SCALAR_NONE : scalar_src;
    shape.vm_rule = VM_ANY;
    shape.sew_ok = 4'b1111;
    shape.needs_vtype = 1'b1;
    return shape;
  endfunction

  // Integer operand source of the funct3
  function automatic scalar_src_e int_scalar(input logic [2:0] f3, input logic unsigned_imm);
    if (f3 == OPIVI) begin
      return unsigned_imm ? SCALAR_UIMM : SCALAR_SIMM;
    end
    return SCALAR_X;
  endfunction

  // Decode OPI instructions
  function automatic insn_shape_t decode_opi();
    insn_shape_t shape;
    scalar_src_e src;
    src   = int_scalar(funct3, 1'b0);
    shape = '0;
    unique case (funct6)
      F6_VADD:  shape = elementwise(UNIT_INT, INT_ADD, 1'b1, is_vv, src);
      F6_VSUB:  if (!is_vi) shape = elementwise(UNIT_INT, INT_SUB, 1'b1, is_vv, src);
      F6_VRSUB: if (!is_vv) shape = elementwise(UNIT_INT, INT_RSUB, 1'b1, 1'b0, src);
      F6_VMINU: if (!is_vi) shape = elementwise(UNIT_INT, INT_MINU, 1'b1, is_vv, src);
      F6_VMIN:  if (!is_vi) shape = elementwise(UNIT_INT, INT_MIN, 1'b1, is_vv, src);
      F6_VMAXU: if (!is_vi) shape = elementwise(UNIT_INT, INT_MAXU, 1'b1, is_vv, src);
      F6_VMAX:  if (!is_vi) shape = elementwise(UNIT_INT, INT_MAX, 1'b1, is_vv, src);
      F6_VANDN: if (!is_vi) shape = elementwise(UNIT_INT, INT_ANDN, 1'b1, is_vv, src);
      F6_VAND:  shape = elementwise(UNIT_INT, INT_AND, 1'b1, is_vv, src);
      F6_VOR:   shape = elementwise(UNIT_INT, INT_OR, 1'b1, is_vv, src);
      F6_VXOR:  shape = elementwise(UNIT_INT, INT_XOR, 1'b1, is_vv, src);
      F6_VRGATHER: begin
        shape = elementwise(UNIT_XLANE, XLN_RGATHER, 1'b1, is_vv, int_scalar(funct3, 1'b1));
        shape.no_overlap = 1'b1;
      end
      F6_VSLIDEUP: begin
        if (is_vv) begin
          shape = elementwise(UNIT_XLANE, XLN_RGATHEREI16, 1'b1, 1'b1, SCALAR_NONE);
          shape.vs1_shape = SHAPE_EI16;
        end else begin
          shape = elementwise(UNIT_XLANE, XLN_SLIDEUP, 1'b1, 1'b0, int_scalar(funct3, 1'b1));
        end
        shape.no_overlap = 1'b1;
      end
      F6_VSLIDEDOWN: begin
        if (!is_vv) begin
          shape = elementwise(UNIT_XLANE, XLN_SLIDEDOWN, 1'b1, 1'b0, int_scalar(funct3, 1'b1));
        end
      end
      F6_VADC, F6_VSBC: begin
        if (!(is_vi && funct6 == F6_VSBC)) begin
          shape = elementwise(UNIT_INT, (funct6 == F6_VADC) ? INT_ADC : INT_SBC, 1'b1, is_vv, src);
          shape.vm_rule = VM_ZERO;
        end
      end
      F6_VMADC, F6_VMSBC: begin
        if (!(is_vi && funct6 == F6_VMSBC)) begin
          shape =
              elementwise(UNIT_INT, (funct6 == F6_VMADC) ? INT_MADC : INT_MSBC, 1'b1, is_vv, src);
          shape.vd_shape = SHAPE_MASK;
          shape.v0_exempt = 1'b1;
        end
      end
      // Bit 0 of funct6 is bit 5 of the vror.vi immediate, so both rotate codes decode it
      F6_VROR, F6_VROL: begin
        if (is_vi) begin
          shape = elementwise(UNIT_INT, INT_ROR, 1'b1, 1'b0, SCALAR_UIMM6);
        end else begin
          shape = elementwise(UNIT_INT, funct6[0] ? INT_ROL : INT_ROR, 1'b1, is_vv, src);
        end
      end
      F6_VMERGE: begin
        shape = elementwise(UNIT_INT, vm ? INT_MV : INT_MERGE, 1'b1, is_vv, src);
        if (vm) begin
          shape.vs2_shape = SHAPE_NONE;
          shape.vs2_zero  = 1'b1;
        end
      end
      F6_VMSEQ, F6_VMSNE, F6_VMSLEU, F6_VMSLE, F6_VMSLTU, F6_VMSLT, F6_VMSGTU, F6_VMSGT: begin
        if (!(is_vi && (funct6 == F6_VMSLTU || funct6 == F6_VMSLT))
            && !(is_vv && (funct6 == F6_VMSGTU || funct6 == F6_VMSGT))) begin
          shape = elementwise(UNIT_INT, uop_code_t'(INT_MSEQ) + uop_code_t'(funct6[2:0]), 1'b1,
                              is_vv, src);
          shape.vd_shape = SHAPE_MASK;
          shape.v0_exempt = 1'b1;
        end
      end
      F6_VSADDU, F6_VSADD: begin
        shape = elementwise(UNIT_INT, funct6[0] ? INT_SADD : INT_SADDU, 1'b1, is_vv, src);
      end
      F6_VSSUBU, F6_VSSUB: begin
        if (!is_vi) begin
          shape = elementwise(UNIT_INT, funct6[0] ? INT_SSUB : INT_SSUBU, 1'b1, is_vv, src);
        end
      end
      F6_VSLL:  shape = elementwise(UNIT_INT, INT_SLL, 1'b1, is_vv, int_scalar(funct3, 1'b1));
      F6_VSMUL: begin
        if (is_vi) begin
          shape = elementwise(UNIT_XLANE, XLN_MV_NR, 1'b1, 1'b0, SCALAR_NONE);
          shape.vd_shape = SHAPE_WHOLE;
          shape.vs2_shape = SHAPE_WHOLE;
          shape.vm_rule = VM_ONE;
          shape.needs_vtype = 1'b0;
          shape.whole_move = 1'b1;
        end else begin
          shape = elementwise(UNIT_INT, INT_SMUL, 1'b1, is_vv, src);
        end
      end
      F6_VSRL:  shape = elementwise(UNIT_INT, INT_SRL, 1'b1, is_vv, int_scalar(funct3, 1'b1));
      F6_VSRA:  shape = elementwise(UNIT_INT, INT_SRA, 1'b1, is_vv, int_scalar(funct3, 1'b1));
      F6_VSSRL, F6_VSSRA: begin
        shape = elementwise(UNIT_INT, funct6[0] ? INT_SSRA : INT_SSRL, 1'b1, is_vv,
                            int_scalar(funct3, 1'b1));
      end
      F6_VNSRL, F6_VNSRA, F6_VNCLIPU, F6_VNCLIP: begin
        shape = elementwise(UNIT_INT, '0, 1'b1, is_vv, int_scalar(funct3, 1'b1));
        unique case (funct6[1:0])
          2'b00:   shape.op = INT_NSRL;
          2'b01:   shape.op = INT_NSRA;
          2'b10:   shape.op = INT_NCLIPU;
          default: shape.op = INT_NCLIP;
        endcase
        shape.vs2_shape = SHAPE_WIDE;
      end
      F6_VWREDSUMU, F6_VWREDSUM: begin
        if (is_vv) begin
          shape = elementwise(UNIT_XLANE, funct6[0] ? XLN_RED_WSUM : XLN_RED_WSUMU, 1'b1, 1'b1,
                              SCALAR_NONE);
          shape.vd_shape = SHAPE_WIDE_ELEM0;
          shape.vs1_shape = SHAPE_WIDE_ELEM0;
          shape.sew_ok = 4'b0111;
          shape.overlap_free = 1'b1;
          shape.v0_exempt = 1'b1;
          shape.vstart_zero = 1'b1;
        end
      end
      F6_VWSLL: begin
        shape = elementwise(UNIT_INT, INT_WSLL, 1'b1, is_vv, int_scalar(funct3, 1'b1));
        shape.vd_shape = SHAPE_WIDE;
      end
      default:  shape = '0;
    endcase
    return shape;
  endfunction

  // Decode OPM instructions
  function automatic insn_shape_t decode_opm();
    insn_shape_t shape;
    shape = '0;
    unique casez (funct6)
      6'b000???: begin
        if (is_vv) begin
          shape = elementwise(UNIT_XLANE, uop_code_t'(XLN_RED_SUM) + uop_code_t'(funct6[2:0]), 1'b1,
                              1'b1, SCALAR_NONE);
          shape.vd_shape = SHAPE_ELEM0;
          shape.vs1_shape = SHAPE_ELEM0;
          shape.overlap_free = 1'b1;
          shape.v0_exempt = 1'b1;
          shape.vstart_zero = 1'b1;
        end
      end
      6'b0010??: begin
        shape = elementwise(UNIT_INT, uop_code_t'(INT_AADDU) + uop_code_t'(funct6[1:0]), 1'b1,
                            is_vv, SCALAR_X);
      end
      F6_VCLMUL, F6_VCLMULH: begin
        shape = elementwise(UNIT_INT, funct6[0] ? INT_CLMULH : INT_CLMUL, 1'b1, is_vv, SCALAR_X);
        shape.sew_ok = 4'b1000;
      end
      F6_VSLIDE1UP, F6_VSLIDE1DOWN: begin
        if (is_vx) begin
          shape = elementwise(UNIT_XLANE, funct6[0] ? XLN_SLIDE1DOWN : XLN_SLIDE1UP, 1'b1, 1'b0,
                              SCALAR_X);
          shape.no_overlap = !funct6[0];
        end
      end
      F6_VWXUNARY0: begin
        if (is_vv) begin
          if (vs1_field == VS1_VMV_X_S) begin
            shape = elementwise(UNIT_XLANE, XLN_MV_X_S, 1'b1, 1'b0, SCALAR_NONE);
            shape.vd_shape = SHAPE_NONE;
            shape.vs2_shape = SHAPE_ELEM0;
            shape.vm_rule = VM_ONE;
            shape.wait_scalar = 1'b1;
          end else if (vs1_field == VS1_VCPOP || vs1_field == VS1_VFIRST) begin
            shape = elementwise(UNIT_XLANE, (vs1_field == VS1_VCPOP) ? XLN_CPOP : XLN_FIRST, 1'b1,
                                1'b0, SCALAR_NONE);
            shape.vd_shape = SHAPE_NONE;
            shape.vs2_shape = SHAPE_MASK;
            shape.vstart_zero = 1'b1;
            shape.wait_scalar = 1'b1;
          end
        end else if (is_vx && vs2_field == '0) begin
          shape = elementwise(UNIT_XLANE, XLN_MV_S_X, 1'b1, 1'b0, SCALAR_X);
          shape.vd_shape = SHAPE_ELEM0;
          shape.vs2_shape = SHAPE_NONE;
          shape.vm_rule = VM_ONE;
        end
      end
      F6_VXUNARY0: begin
        if (is_vv && vs1_field[4:3] == 2'b00 && vs1_field[2:1] != 2'b00) begin
          shape =
              elementwise(UNIT_INT, vs1_field[0] ? INT_SEXT : INT_ZEXT, 1'b1, 1'b0, SCALAR_NONE);
          shape.vs2_shape = SHAPE_EXT;
          shape.ext_log = 2'd0 - vs1_field[2:1];
        end else if (is_vv) begin
          unique case (vs1_field)
            VS1_VBREV8: shape = elementwise(UNIT_INT, INT_BREV8, 1'b1, 1'b0, SCALAR_NONE);
            VS1_VREV8: shape = elementwise(UNIT_INT, INT_REV8, 1'b1, 1'b0, SCALAR_NONE);
            VS1_VBREV: shape = elementwise(UNIT_INT, INT_BREV, 1'b1, 1'b0, SCALAR_NONE);
            VS1_VCLZ: shape = elementwise(UNIT_INT, INT_CLZ, 1'b1, 1'b0, SCALAR_NONE);
            VS1_VCTZ: shape = elementwise(UNIT_INT, INT_CTZ, 1'b1, 1'b0, SCALAR_NONE);
            VS1_VCPOP_V: shape = elementwise(UNIT_INT, INT_CPOP, 1'b1, 1'b0, SCALAR_NONE);
            default: shape = '0;
          endcase
        end
      end
      F6_VMUNARY0: begin
        if (is_vv) begin
          unique case (vs1_field)
            VS1_VMSBF, VS1_VMSOF, VS1_VMSIF: begin
              shape = elementwise(UNIT_XLANE, '0, 1'b1, 1'b0, SCALAR_NONE);
              shape.op = (vs1_field == VS1_VMSBF) ? XLN_MSBF :
                         (vs1_field == VS1_VMSOF) ? XLN_MSOF : XLN_MSIF;
              shape.vd_shape = SHAPE_MASK;
              shape.vs2_shape = SHAPE_MASK;
              shape.no_overlap = 1'b1;
              shape.vstart_zero = 1'b1;
            end
            VS1_VIOTA: begin
              shape = elementwise(UNIT_XLANE, XLN_IOTA, 1'b1, 1'b0, SCALAR_NONE);
              shape.vs2_shape = SHAPE_MASK;
              shape.no_overlap = 1'b1;
              shape.vstart_zero = 1'b1;
            end
            VS1_VID: begin
              if (vs2_field == '0) begin
                shape = elementwise(UNIT_INT, INT_VID, 1'b1, 1'b0, SCALAR_NONE);
                shape.vs2_shape = SHAPE_NONE;
                shape.vs2_zero = 1'b1;
              end
            end
            default: shape = '0;
          endcase
        end
      end
      F6_VCOMPRESS: begin
        if (is_vv) begin
          shape = elementwise(UNIT_XLANE, XLN_COMPRESS, 1'b1, 1'b1, SCALAR_NONE);
          shape.vs1_shape = SHAPE_MASK;
          shape.vm_rule = VM_ONE;
          shape.no_overlap = 1'b1;
          shape.vstart_zero = 1'b1;
        end
      end
      6'b011???: begin
        if (is_vv) begin
          shape = elementwise(UNIT_INT, '0, 1'b1, 1'b1, SCALAR_NONE);
          unique case (funct6[2:0])
            3'b000:  shape.op = INT_MANDN;
            3'b001:  shape.op = INT_MAND;
            3'b010:  shape.op = INT_MOR;
            3'b011:  shape.op = INT_MXOR;
            3'b100:  shape.op = INT_MORN;
            3'b101:  shape.op = INT_MNAND;
            3'b110:  shape.op = INT_MNOR;
            default: shape.op = INT_MXNOR;
          endcase
          shape.vd_shape  = SHAPE_MASK;
          shape.vs2_shape = SHAPE_MASK;
          shape.vs1_shape = SHAPE_MASK;
          shape.vm_rule   = VM_ONE;
        end
      end
      6'b1000??: begin
        shape = elementwise(UNIT_INT, uop_code_t'(INT_DIVU) + uop_code_t'(funct6[1:0]), 1'b1, is_vv,
                            SCALAR_X);
      end
      6'b1001??: begin
        unique case (funct6[1:0])
          2'b00:   shape = elementwise(UNIT_INT, INT_MULHU, 1'b1, is_vv, SCALAR_X);
          2'b01:   shape = elementwise(UNIT_INT, INT_MUL, 1'b1, is_vv, SCALAR_X);
          2'b10:   shape = elementwise(UNIT_INT, INT_MULHSU, 1'b1, is_vv, SCALAR_X);
          default: shape = elementwise(UNIT_INT, INT_MULH, 1'b1, is_vv, SCALAR_X);
        endcase
      end
      F6_VMADD, F6_VNMSUB, F6_VMACC, F6_VNMSAC: begin
        unique case (funct6[2:1])
          2'b00:   shape = elementwise(UNIT_INT, INT_MADD, 1'b1, is_vv, SCALAR_X);
          2'b01:   shape = elementwise(UNIT_INT, INT_NMSUB, 1'b1, is_vv, SCALAR_X);
          2'b10:   shape = elementwise(UNIT_INT, INT_MACC, 1'b1, is_vv, SCALAR_X);
          default: shape = elementwise(UNIT_INT, INT_NMSAC, 1'b1, is_vv, SCALAR_X);
        endcase
        shape.vd_is_src = 1'b1;
      end
      6'b1100??: begin
        shape = elementwise(UNIT_INT, uop_code_t'(INT_WADDU) + uop_code_t'(funct6[1:0]), 1'b1,
                            is_vv, SCALAR_X);
        shape.vd_shape = SHAPE_WIDE;
      end
      6'b1101??: begin
        shape = elementwise(UNIT_INT, uop_code_t'(INT_WADDU) + uop_code_t'(funct6[1:0]), 1'b1,
                            is_vv, SCALAR_X);
        shape.vd_shape = SHAPE_WIDE;
        shape.vs2_shape = SHAPE_WIDE;
      end
      F6_VWMULU, F6_VWMULSU, F6_VWMUL: begin
        shape = elementwise(UNIT_INT, '0, 1'b1, is_vv, SCALAR_X);
        shape.op = (funct6 == F6_VWMULU) ? INT_WMULU :
                   (funct6 == F6_VWMULSU) ? INT_WMULSU : INT_WMUL;
        shape.vd_shape = SHAPE_WIDE;
      end
      F6_VWMACCU, F6_VWMACC, F6_VWMACCUS, F6_VWMACCSU: begin
        if (!(is_vv && funct6 == F6_VWMACCUS)) begin
          shape = elementwise(UNIT_INT, '0, 1'b1, is_vv, SCALAR_X);
          shape.op = (funct6 == F6_VWMACCU) ? INT_WMACCU :
                     (funct6 == F6_VWMACC) ? INT_WMACC :
                     (funct6 == F6_VWMACCUS) ? INT_WMACCUS : INT_WMACCSU;
          shape.vd_shape = SHAPE_WIDE;
          shape.vd_is_src = 1'b1;
        end
      end
      default: shape = '0;
    endcase
    return shape;
  endfunction

  // Mark a floating-point operation
  function automatic insn_shape_t fp_op(input unit_e unit, input uop_code_t op,
                                        input logic supported, input logic rounds);
    insn_shape_t shape;
    shape = elementwise(unit, op, supported, funct3 == OPFVV, SCALAR_F);
    shape.fp_scalar = (funct3 == OPFVF);
    shape.sew_ok = 4'b1110;
    shape.uses_rm = rounds;
    return shape;
  endfunction

  // Decode OPF conversions (VFUNARY0)
  function automatic insn_shape_t decode_fcvt();
    insn_shape_t shape;
    shape = '0;
    unique case (vs1_field)
      VS1_VFCVT_XU_F: shape = fp_op(UNIT_FPU, FPU_CVT_XU_F, 1'b1, 1'b1);
      VS1_VFCVT_X_F: shape = fp_op(UNIT_FPU, FPU_CVT_X_F, 1'b1, 1'b1);
      VS1_VFCVT_F_XU: shape = fp_op(UNIT_FPU, FPU_CVT_F_XU, 1'b1, 1'b1);
      VS1_VFCVT_F_X: shape = fp_op(UNIT_FPU, FPU_CVT_F_X, 1'b1, 1'b1);
      VS1_VFCVT_RTZ_XU_F: shape = fp_op(UNIT_FPU, FPU_CVT_RTZ_XU_F, 1'b1, 1'b0);
      VS1_VFCVT_RTZ_X_F: shape = fp_op(UNIT_FPU, FPU_CVT_RTZ_X_F, 1'b1, 1'b0);
      VS1_VFWCVT_XU_F, VS1_VFWCVT_X_F: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_X_F : FPU_CVT_XU_F, 1'b1, 1'b1);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      VS1_VFWCVT_F_XU, VS1_VFWCVT_F_X: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_F_X : FPU_CVT_F_XU, 1'b1, 1'b0);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0111;
      end
      VS1_VFWCVT_F_F: begin
        shape = fp_op(UNIT_FPU, FPU_CVT_F_F, 1'b1, 1'b0);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      VS1_VFWCVTBF16_F_F: begin
        shape = fp_op(UNIT_FPU, FPU_CVT_BF16, 1'b1, 1'b0);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0010;
      end
      VS1_VFWCVT_RTZ_XU_F, VS1_VFWCVT_RTZ_X_F: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_RTZ_X_F : FPU_CVT_RTZ_XU_F, 1'b1, 1'b0);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      VS1_VFNCVT_XU_F, VS1_VFNCVT_X_F: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_X_F : FPU_CVT_XU_F, 1'b1, 1'b1);
        shape.vs2_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0111;
      end
      VS1_VFNCVT_F_XU, VS1_VFNCVT_F_X: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_F_X : FPU_CVT_F_XU, 1'b1, 1'b1);
        shape.vs2_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      VS1_VFNCVT_F_F, VS1_VFNCVT_ROD_F_F: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_ROD_F_F : FPU_CVT_F_F, 1'b1, !vs1_field[0]);
        shape.vs2_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      VS1_VFNCVTBF16_F_F: begin
        shape = fp_op(UNIT_FPU, FPU_CVT_BF16, 1'b1, 1'b1);
        shape.vs2_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0010;
      end
      VS1_VFNCVT_RTZ_XU_F, VS1_VFNCVT_RTZ_X_F: begin
        shape = fp_op(UNIT_FPU, vs1_field[0] ? FPU_CVT_RTZ_X_F : FPU_CVT_RTZ_XU_F, 1'b1, 1'b0);
        shape.vs2_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0111;
      end
      default: shape = '0;
    endcase
    shape.vs1_shape = SHAPE_NONE;
    return shape;
  endfunction

  // Decode OPF instructions
  function automatic insn_shape_t decode_opf();
    insn_shape_t shape;
    logic vf_only;
    logic vv_only;
    vf_only = (funct3 == OPFVF);
    vv_only = (funct3 == OPFVV);
    shape   = '0;
    unique case (funct6)
      F6_VFADD: shape = fp_op(UNIT_FPU, FPU_ADD, 1'b1, 1'b1);
      F6_VFSUB: shape = fp_op(UNIT_FPU, FPU_SUB, 1'b1, 1'b1);
      F6_VFMIN: shape = fp_op(UNIT_FPU, FPU_MIN, 1'b1, 1'b0);
      F6_VFMAX: shape = fp_op(UNIT_FPU, FPU_MAX, 1'b1, 1'b0);
      F6_VFSGNJ: shape = fp_op(UNIT_FPU, FPU_SGNJ, 1'b1, 1'b0);
      F6_VFSGNJN: shape = fp_op(UNIT_FPU, FPU_SGNJN, 1'b1, 1'b0);
      F6_VFSGNJX: shape = fp_op(UNIT_FPU, FPU_SGNJX, 1'b1, 1'b0);
      F6_VFREDUSUM, F6_VFREDOSUM, F6_VFREDMIN, F6_VFREDMAX: begin
        if (vv_only) begin
          shape = fp_op(UNIT_XLANE, uop_code_t'(XLN_RED_FUSUM) + uop_code_t'(funct6[2:1]), 1'b1,
                        !funct6[2]);
          shape.vd_shape = SHAPE_ELEM0;
          shape.vs1_shape = SHAPE_ELEM0;
          shape.overlap_free = 1'b1;
          shape.v0_exempt = 1'b1;
          shape.vstart_zero = 1'b1;
        end
      end
      F6_VFWREDUSUM, F6_VFWREDOSUM: begin
        if (vv_only) begin
          shape = fp_op(UNIT_XLANE, funct6[1] ? XLN_RED_FWOSUM : XLN_RED_FWUSUM, 1'b1, 1'b1);
          shape.vd_shape = SHAPE_WIDE_ELEM0;
          shape.vs1_shape = SHAPE_WIDE_ELEM0;
          shape.sew_ok = 4'b0110;
          shape.overlap_free = 1'b1;
          shape.v0_exempt = 1'b1;
          shape.vstart_zero = 1'b1;
        end
      end
      F6_VFSLIDE1UP, F6_VFSLIDE1DOWN: begin
        if (vf_only) begin
          shape = fp_op(UNIT_XLANE, funct6[0] ? XLN_FSLIDE1DOWN : XLN_FSLIDE1UP, 1'b1, 1'b0);
          shape.no_overlap = !funct6[0];
        end
      end
      F6_VWFUNARY0: begin
        if (vv_only && vs1_field == VS1_VMV_X_S) begin
          shape = fp_op(UNIT_XLANE, XLN_FMV_F_S, 1'b1, 1'b0);
          shape.vd_shape = SHAPE_NONE;
          shape.vs2_shape = SHAPE_ELEM0;
          shape.vs1_shape = SHAPE_NONE;
          shape.vm_rule = VM_ONE;
          shape.wait_scalar = 1'b1;
        end else if (vf_only && vs2_field == '0) begin
          shape = fp_op(UNIT_XLANE, XLN_FMV_S_F, 1'b1, 1'b0);
          shape.vd_shape = SHAPE_ELEM0;
          shape.vs2_shape = SHAPE_NONE;
          shape.vm_rule = VM_ONE;
        end
      end
      F6_VFUNARY0: if (vv_only) shape = decode_fcvt();
      F6_VFUNARY1: begin
        if (vv_only) begin
          unique case (vs1_field)
            VS1_VFSQRT: shape = fp_op(UNIT_FPU, FPU_SQRT, 1'b1, 1'b1);
            VS1_VFRSQRT7: shape = fp_op(UNIT_FPU, FPU_RSQRT7, 1'b1, 1'b0);
            VS1_VFREC7: shape = fp_op(UNIT_FPU, FPU_REC7, 1'b1, 1'b1);
            VS1_VFCLASS: shape = fp_op(UNIT_FPU, FPU_CLASS, 1'b1, 1'b0);
            default: shape = '0;
          endcase
          shape.vs1_shape = SHAPE_NONE;
        end
      end
      F6_VFMERGE: begin
        if (vf_only) begin
          shape = fp_op(UNIT_INT, vm ? INT_MV : INT_MERGE, 1'b1, 1'b0);
          if (vm) begin
            shape.vs2_shape = SHAPE_NONE;
            shape.vs2_zero  = 1'b1;
          end
        end
      end
      F6_VMFEQ, F6_VMFLE, F6_VMFLT, F6_VMFNE: begin
        shape = fp_op(UNIT_FPU, '0, 1'b1, 1'b0);
        shape.op = (funct6 == F6_VMFEQ) ? FPU_MFEQ : (funct6 == F6_VMFLE) ? FPU_MFLE :
                   (funct6 == F6_VMFLT) ? FPU_MFLT : FPU_MFNE;
        shape.vd_shape = SHAPE_MASK;
        shape.v0_exempt = 1'b1;
      end
      F6_VMFGT, F6_VMFGE: begin
        if (vf_only) begin
          shape = fp_op(UNIT_FPU, (funct6 == F6_VMFGT) ? FPU_MFGT : FPU_MFGE, 1'b1, 1'b0);
          shape.vd_shape = SHAPE_MASK;
          shape.v0_exempt = 1'b1;
        end
      end
      F6_VFDIV: shape = fp_op(UNIT_FPU, FPU_DIV, 1'b1, 1'b1);
      F6_VFRDIV: if (vf_only) shape = fp_op(UNIT_FPU, FPU_RDIV, 1'b1, 1'b1);
      F6_VFMUL: shape = fp_op(UNIT_FMA, FMA_MUL, 1'b1, 1'b1);
      F6_VFRSUB: if (vf_only) shape = fp_op(UNIT_FPU, FPU_RSUB, 1'b1, 1'b1);
      F6_VFMADD, F6_VFNMADD, F6_VFMSUB, F6_VFNMSUB, F6_VFMACC, F6_VFNMACC, F6_VFMSAC,
      F6_VFNMSAC: begin
        shape = fp_op(UNIT_FMA, '0, 1'b1, 1'b1);
        shape.op = funct6[2] ? uop_code_t'(FMA_MACC) + uop_code_t'(funct6[1:0]) :
                   uop_code_t'(FMA_MADD) + uop_code_t'(funct6[1:0]);
        shape.vd_is_src = 1'b1;
      end
      F6_VFWADD, F6_VFWSUB, F6_VFWADD_W, F6_VFWSUB_W: begin
        shape = fp_op(UNIT_FPU, funct6[1] ? FPU_SUB : FPU_ADD, 1'b1, 1'b1);
        shape.vd_shape = SHAPE_WIDE;
        shape.vs2_shape = funct6[2] ? SHAPE_WIDE : SHAPE_SEW;
        shape.sew_ok = 4'b0110;
      end
      F6_VFWMUL: begin
        shape = fp_op(UNIT_FMA, FMA_MUL, 1'b1, 1'b1);
        shape.vd_shape = SHAPE_WIDE;
        shape.sew_ok = 4'b0110;
      end
      F6_VFWMACCBF16: begin
        shape = fp_op(UNIT_FMA, FMA_WMACC_BF16, 1'b1, 1'b1);
        shape.vd_shape = SHAPE_WIDE;
        shape.vd_is_src = 1'b1;
        shape.sew_ok = 4'b0010;
      end
      F6_VFWMACC, F6_VFWNMACC, F6_VFWMSAC, F6_VFWNMSAC: begin
        shape = fp_op(UNIT_FMA, uop_code_t'(FMA_MACC) + uop_code_t'(funct6[1:0]), 1'b1, 1'b1);
        shape.vd_shape = SHAPE_WIDE;
        shape.vd_is_src = 1'b1;
        shape.sew_ok = 4'b0110;
      end
      default: shape = '0;
    endcase
    return shape;
  endfunction

  // Set the common fields of an element-group operation
  function automatic insn_shape_t element_group(input uop_code_t op, input logic vd_source,
                                                input logic vector_vs1,
                                                input scalar_src_e scalar_src);
    insn_shape_t shape;
    shape = elementwise(UNIT_XLANE, op, 1'b1, vector_vs1, scalar_src);
    shape.vd_is_src = vd_source;
    shape.vm_rule = VM_ONE;
    shape.sew_ok = 4'b0100;
    shape.egs_log2 = 2'd2;
    return shape;
  endfunction

  // Decode the OP-VE element-group instructions
  // The scalar element group of a .vs form is one register whatever LMUL is, which the
  // element-0 shape gives: one register, unaligned, at SEW.
  function automatic insn_shape_t decode_opve();
    insn_shape_t shape;
    logic scalar_group;
    scalar_group = (funct6 == F6_VCRYPTO_VS);
    shape = '0;
    if (funct3 == OPMVV) begin
      unique case (funct6)
        F6_VCRYPTO_VV, F6_VCRYPTO_VS: begin
          unique case (vs1_field)
            VS1_VAESEF: shape = element_group(scalar_group ? XLN_AESEF_VS : XLN_AESEF_VV, 1'b1,
                                              1'b0, SCALAR_NONE);
            VS1_VAESEM: shape = element_group(scalar_group ? XLN_AESEM_VS : XLN_AESEM_VV, 1'b1,
                                              1'b0, SCALAR_NONE);
            VS1_VAESDF: shape = element_group(scalar_group ? XLN_AESDF_VS : XLN_AESDF_VV, 1'b1,
                                              1'b0, SCALAR_NONE);
            VS1_VAESDM: shape = element_group(scalar_group ? XLN_AESDM_VS : XLN_AESDM_VV, 1'b1,
                                              1'b0, SCALAR_NONE);
            VS1_VSM4R: shape = element_group(scalar_group ? XLN_SM4R_VS : XLN_SM4R_VV, 1'b1,
                                             1'b0, SCALAR_NONE);
            VS1_VAESZ: begin
              if (scalar_group) begin
                shape = element_group(XLN_AESZ_VS, 1'b1, 1'b0, SCALAR_NONE);
              end
            end
            VS1_VGMUL: begin
              if (!scalar_group) begin
                shape = element_group(XLN_GMUL, 1'b1, 1'b0, SCALAR_NONE);
              end
            end
            default: shape = '0;
          endcase
          if (scalar_group) begin
            shape.vs2_shape = SHAPE_ELEM0;
            shape.vs2_no_overlap = 1'b1;
          end
        end
        F6_VAESKF1: shape = element_group(XLN_AESKF1, 1'b0, 1'b0, SCALAR_UIMM);
        F6_VAESKF2: shape = element_group(XLN_AESKF2, 1'b1, 1'b0, SCALAR_UIMM);
        F6_VSM4K: shape = element_group(XLN_SM4K, 1'b0, 1'b0, SCALAR_UIMM);
        F6_VGHSH: shape = element_group(XLN_GHSH, 1'b1, 1'b1, SCALAR_NONE);
        F6_VSHA2MS, F6_VSHA2CH, F6_VSHA2CL: begin
          shape = element_group('0, 1'b1, 1'b1, SCALAR_NONE);
          shape.op = (funct6 == F6_VSHA2MS) ? XLN_SHA2MS :
                     (funct6 == F6_VSHA2CH) ? XLN_SHA2CH : XLN_SHA2CL;
          shape.sew_ok = 4'b1100;
          shape.no_overlap = 1'b1;
        end
        F6_VSM3ME, F6_VSM3C: begin
          if (funct6 == F6_VSM3ME) begin
            shape = element_group(XLN_SM3ME, 1'b0, 1'b1, SCALAR_NONE);
          end else begin
            shape = element_group(XLN_SM3C, 1'b1, 1'b0, SCALAR_UIMM);
          end
          shape.vs2_no_overlap = 1'b1;
          shape.egs_log2 = 2'd3;
        end
        default: shape = '0;
      endcase
    end
    return shape;
  endfunction

  // Decode vector loads and stores
  function automatic insn_shape_t decode_mem(input logic is_store);
    insn_shape_t shape;
    logic [4:0] umop;
    logic [1:0] eew;
    logic width_ok;
    umop = vs2_field;
    width_ok = (width == WIDTH_E8) || (width == WIDTH_E16) || (width == WIDTH_E32)
               || (width == WIDTH_E64);
    eew = (width == WIDTH_E8) ? 2'd0 : width[1:0];
    shape = '0;
    shape.is_mem = 1'b1;
    shape.is_store = is_store;
    shape.nf = insn_i[31:29];
    shape.mem_eew = eew;
    shape.unit = is_store ? UNIT_STORE : UNIT_LOAD;
    shape.vd_shape = SHAPE_MEM;
    shape.vd_is_src = is_store;
    shape.vm_rule = VM_ANY;
    shape.sew_ok = 4'b1111;
    shape.needs_vtype = 1'b1;
    shape.v0_exempt = is_store;
    if (width_ok && !mew) begin
      unique case (mop)
        MOP_UNIT: begin
          unique case (umop)
            UMOP_UNIT: begin
              shape.known = 1'b1;
              shape.supported = 1'b1;
              shape.mem_mode = MEM_UNIT;
            end
            UMOP_WHOLE: begin
              shape.known = 1'b1;
              shape.supported = 1'b1;
              shape.mem_mode = MEM_WHOLE;
              shape.vd_shape = SHAPE_WHOLE;
              shape.vm_rule = VM_ONE;
              shape.needs_vtype = 1'b0;
              if (is_store && width != WIDTH_E8) begin
                shape.known = 1'b0;
              end
            end
            UMOP_MASK: begin
              shape.known = (width == WIDTH_E8) && (shape.nf == '0);
              shape.supported = 1'b1;
              shape.mem_mode = MEM_MASK;
              shape.vd_shape = SHAPE_MASK;
              shape.vm_rule = VM_ONE;
            end
            UMOP_FOF: begin
              shape.known = !is_store;
              shape.supported = 1'b1;
              shape.mem_mode = MEM_FOF;
            end
            default: shape.known = 1'b0;
          endcase
        end
        MOP_STRIDED: begin
          shape.known = 1'b1;
          shape.supported = 1'b1;
          shape.mem_mode = MEM_STRIDED;
        end
        default: begin
          shape.known = 1'b1;
          shape.supported = 1'b1;
          shape.mem_mode = (mop == MOP_INDEXED_ORD) ? MEM_INDEXED_ORD : MEM_INDEXED;
          shape.vd_shape = SHAPE_SEW;
          shape.vs2_shape = SHAPE_INDEX;
          shape.no_overlap = !is_store && (shape.nf != '0);
        end
      endcase
    end
    shape.supported = shape.supported && shape.known;
    return shape;
  endfunction

  // Select the decoder of the major opcode
  always_comb begin
    shape_o = '0;
    unique case (opcode)
      OPC_OP_V: begin
        unique case (funct3)
          OPIVV, OPIVX, OPIVI: shape_o = decode_opi();
          OPMVV, OPMVX: shape_o = decode_opm();
          OPFVV, OPFVF: shape_o = decode_opf();
          default: shape_o = '0;
        endcase
      end
      OPC_LOAD_FP: shape_o = decode_mem(1'b0);
      OPC_STORE_FP: shape_o = decode_mem(1'b1);
      OPC_OP_VE: shape_o = decode_opve();
      default: shape_o = '0;
    endcase
  end

`ifndef SYNTHESIS
  // Check that only known encodings are marked as executed
  always_comb begin
    if (shape_o.supported) begin
      supported_is_known : assert (shape_o.known);
    end
  end
`endif

endmodule

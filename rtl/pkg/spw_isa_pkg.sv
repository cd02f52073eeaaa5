// Vector ISA encodings

package spw_isa_pkg;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;
  localparam logic [6:0] OPC_OP_VE = 7'b1110111;

  // OP-V funct3 categories
  typedef enum logic [2:0] {
    OPIVV = 3'b000,
    OPFVV = 3'b001,
    OPMVV = 3'b010,
    OPIVI = 3'b011,
    OPIVX = 3'b100,
    OPFVF = 3'b101,
    OPMVX = 3'b110,
    OPCFG = 3'b111
  } funct3_e;

  // Instruction fields
  localparam int unsigned INSN_VM_BIT = 25;
  localparam int unsigned INSN_MEW_BIT = 28;

  // OPI funct6
  localparam logic [5:0] F6_VADD = 6'b000000;
  localparam logic [5:0] F6_VANDN = 6'b000001;
  localparam logic [5:0] F6_VSUB = 6'b000010;
  localparam logic [5:0] F6_VRSUB = 6'b000011;
  localparam logic [5:0] F6_VMINU = 6'b000100;
  localparam logic [5:0] F6_VMIN = 6'b000101;
  localparam logic [5:0] F6_VMAXU = 6'b000110;
  localparam logic [5:0] F6_VMAX = 6'b000111;
  localparam logic [5:0] F6_VAND = 6'b001001;
  localparam logic [5:0] F6_VOR = 6'b001010;
  localparam logic [5:0] F6_VXOR = 6'b001011;
  localparam logic [5:0] F6_VRGATHER = 6'b001100;
  localparam logic [5:0] F6_VSLIDEUP = 6'b001110;
  localparam logic [5:0] F6_VRGATHEREI16 = 6'b001110;
  localparam logic [5:0] F6_VSLIDEDOWN = 6'b001111;
  localparam logic [5:0] F6_VADC = 6'b010000;
  localparam logic [5:0] F6_VMADC = 6'b010001;
  localparam logic [5:0] F6_VSBC = 6'b010010;
  localparam logic [5:0] F6_VMSBC = 6'b010011;
  localparam logic [5:0] F6_VROR = 6'b010100;
  localparam logic [5:0] F6_VROL = 6'b010101;
  localparam logic [5:0] F6_VMERGE = 6'b010111;
  localparam logic [5:0] F6_VMSEQ = 6'b011000;
  localparam logic [5:0] F6_VMSNE = 6'b011001;
  localparam logic [5:0] F6_VMSLTU = 6'b011010;
  localparam logic [5:0] F6_VMSLT = 6'b011011;
  localparam logic [5:0] F6_VMSLEU = 6'b011100;
  localparam logic [5:0] F6_VMSLE = 6'b011101;
  localparam logic [5:0] F6_VMSGTU = 6'b011110;
  localparam logic [5:0] F6_VMSGT = 6'b011111;
  localparam logic [5:0] F6_VSADDU = 6'b100000;
  localparam logic [5:0] F6_VSADD = 6'b100001;
  localparam logic [5:0] F6_VSSUBU = 6'b100010;
  localparam logic [5:0] F6_VSSUB = 6'b100011;
  localparam logic [5:0] F6_VSLL = 6'b100101;
  localparam logic [5:0] F6_VSMUL = 6'b100111;
  localparam logic [5:0] F6_VMVNR = 6'b100111;
  localparam logic [5:0] F6_VSRL = 6'b101000;
  localparam logic [5:0] F6_VSRA = 6'b101001;
  localparam logic [5:0] F6_VSSRL = 6'b101010;
  localparam logic [5:0] F6_VSSRA = 6'b101011;
  localparam logic [5:0] F6_VNSRL = 6'b101100;
  localparam logic [5:0] F6_VNSRA = 6'b101101;
  localparam logic [5:0] F6_VNCLIPU = 6'b101110;
  localparam logic [5:0] F6_VNCLIP = 6'b101111;
  localparam logic [5:0] F6_VWREDSUMU = 6'b110000;
  localparam logic [5:0] F6_VWREDSUM = 6'b110001;
  localparam logic [5:0] F6_VWSLL = 6'b110101;

  // OPM funct6
  localparam logic [5:0] F6_VREDSUM = 6'b000000;
  localparam logic [5:0] F6_VREDMAX = 6'b000111;
  localparam logic [5:0] F6_VAADDU = 6'b001000;
  localparam logic [5:0] F6_VASUB = 6'b001011;
  localparam logic [5:0] F6_VCLMUL = 6'b001100;
  localparam logic [5:0] F6_VCLMULH = 6'b001101;
  localparam logic [5:0] F6_VSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VSLIDE1DOWN = 6'b001111;
  localparam logic [5:0] F6_VWXUNARY0 = 6'b010000;
  localparam logic [5:0] F6_VXUNARY0 = 6'b010010;
  localparam logic [5:0] F6_VMUNARY0 = 6'b010100;
  localparam logic [5:0] F6_VCOMPRESS = 6'b010111;
  localparam logic [5:0] F6_VMANDN = 6'b011000;
  localparam logic [5:0] F6_VMAND = 6'b011001;
  localparam logic [5:0] F6_VMOR = 6'b011010;
  localparam logic [5:0] F6_VMXOR = 6'b011011;
  localparam logic [5:0] F6_VMORN = 6'b011100;
  localparam logic [5:0] F6_VMNAND = 6'b011101;
  localparam logic [5:0] F6_VMNOR = 6'b011110;
  localparam logic [5:0] F6_VMXNOR = 6'b011111;
  localparam logic [5:0] F6_VDIVU = 6'b100000;
  localparam logic [5:0] F6_VMULH = 6'b100111;
  localparam logic [5:0] F6_VMADD = 6'b101001;
  localparam logic [5:0] F6_VNMSUB = 6'b101011;
  localparam logic [5:0] F6_VMACC = 6'b101101;
  localparam logic [5:0] F6_VNMSAC = 6'b101111;
  localparam logic [5:0] F6_VWADDU = 6'b110000;
  localparam logic [5:0] F6_VWADD = 6'b110001;
  localparam logic [5:0] F6_VWSUBU = 6'b110010;
  localparam logic [5:0] F6_VWSUB = 6'b110011;
  localparam logic [5:0] F6_VWADDU_W = 6'b110100;
  localparam logic [5:0] F6_VWADD_W = 6'b110101;
  localparam logic [5:0] F6_VWSUBU_W = 6'b110110;
  localparam logic [5:0] F6_VWSUB_W = 6'b110111;
  localparam logic [5:0] F6_VWMULU = 6'b111000;
  localparam logic [5:0] F6_VWMULSU = 6'b111010;
  localparam logic [5:0] F6_VWMUL = 6'b111011;
  localparam logic [5:0] F6_VWMACCU = 6'b111100;
  localparam logic [5:0] F6_VWMACC = 6'b111101;
  localparam logic [5:0] F6_VWMACCUS = 6'b111110;
  localparam logic [5:0] F6_VWMACCSU = 6'b111111;

  // OPF funct6
  localparam logic [5:0] F6_VFADD = 6'b000000;
  localparam logic [5:0] F6_VFREDUSUM = 6'b000001;
  localparam logic [5:0] F6_VFSUB = 6'b000010;
  localparam logic [5:0] F6_VFREDOSUM = 6'b000011;
  localparam logic [5:0] F6_VFMIN = 6'b000100;
  localparam logic [5:0] F6_VFREDMIN = 6'b000101;
  localparam logic [5:0] F6_VFMAX = 6'b000110;
  localparam logic [5:0] F6_VFREDMAX = 6'b000111;
  localparam logic [5:0] F6_VFSGNJ = 6'b001000;
  localparam logic [5:0] F6_VFSGNJN = 6'b001001;
  localparam logic [5:0] F6_VFSGNJX = 6'b001010;
  localparam logic [5:0] F6_VFSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VFSLIDE1DOWN = 6'b001111;
  localparam logic [5:0] F6_VWFUNARY0 = 6'b010000;
  localparam logic [5:0] F6_VFUNARY0 = 6'b010010;
  localparam logic [5:0] F6_VFUNARY1 = 6'b010011;
  localparam logic [5:0] F6_VFMERGE = 6'b010111;
  localparam logic [5:0] F6_VMFEQ = 6'b011000;
  localparam logic [5:0] F6_VMFLE = 6'b011001;
  localparam logic [5:0] F6_VMFLT = 6'b011011;
  localparam logic [5:0] F6_VMFNE = 6'b011100;
  localparam logic [5:0] F6_VMFGT = 6'b011101;
  localparam logic [5:0] F6_VMFGE = 6'b011111;
  localparam logic [5:0] F6_VFDIV = 6'b100000;
  localparam logic [5:0] F6_VFRDIV = 6'b100001;
  localparam logic [5:0] F6_VFMUL = 6'b100100;
  localparam logic [5:0] F6_VFRSUB = 6'b100111;
  localparam logic [5:0] F6_VFMADD = 6'b101000;
  localparam logic [5:0] F6_VFNMADD = 6'b101001;
  localparam logic [5:0] F6_VFMSUB = 6'b101010;
  localparam logic [5:0] F6_VFNMSUB = 6'b101011;
  localparam logic [5:0] F6_VFMACC = 6'b101100;
  localparam logic [5:0] F6_VFNMACC = 6'b101101;
  localparam logic [5:0] F6_VFMSAC = 6'b101110;
  localparam logic [5:0] F6_VFNMSAC = 6'b101111;
  localparam logic [5:0] F6_VFWADD = 6'b110000;
  localparam logic [5:0] F6_VFWREDUSUM = 6'b110001;
  localparam logic [5:0] F6_VFWSUB = 6'b110010;
  localparam logic [5:0] F6_VFWREDOSUM = 6'b110011;
  localparam logic [5:0] F6_VFWADD_W = 6'b110100;
  localparam logic [5:0] F6_VFWSUB_W = 6'b110110;
  localparam logic [5:0] F6_VFWMUL = 6'b111000;
  localparam logic [5:0] F6_VFWMACCBF16 = 6'b111011;
  localparam logic [5:0] F6_VFWMACC = 6'b111100;
  localparam logic [5:0] F6_VFWNMACC = 6'b111101;
  localparam logic [5:0] F6_VFWMSAC = 6'b111110;
  localparam logic [5:0] F6_VFWNMSAC = 6'b111111;

  // VWXUNARY0 and VWFUNARY0 (vs1 field)
  localparam logic [4:0] VS1_VMV_X_S = 5'b00000;
  localparam logic [4:0] VS1_VCPOP = 5'b10000;
  localparam logic [4:0] VS1_VFIRST = 5'b10001;

  // OP-VE funct6, all under OPMVV
  localparam logic [5:0] F6_VSM3ME = 6'b100000;
  localparam logic [5:0] F6_VSM4K = 6'b100001;
  localparam logic [5:0] F6_VAESKF1 = 6'b100010;
  localparam logic [5:0] F6_VCRYPTO_VV = 6'b101000;
  localparam logic [5:0] F6_VCRYPTO_VS = 6'b101001;
  localparam logic [5:0] F6_VAESKF2 = 6'b101010;
  localparam logic [5:0] F6_VSM3C = 6'b101011;
  localparam logic [5:0] F6_VGHSH = 6'b101100;
  localparam logic [5:0] F6_VSHA2MS = 6'b101101;
  localparam logic [5:0] F6_VSHA2CH = 6'b101110;
  localparam logic [5:0] F6_VSHA2CL = 6'b101111;

  // OP-VE vector-vector and vector-scalar rounds (vs1 field)
  localparam logic [4:0] VS1_VAESDM = 5'b00000;
  localparam logic [4:0] VS1_VAESDF = 5'b00001;
  localparam logic [4:0] VS1_VAESEM = 5'b00010;
  localparam logic [4:0] VS1_VAESEF = 5'b00011;
  localparam logic [4:0] VS1_VAESZ = 5'b00111;
  localparam logic [4:0] VS1_VSM4R = 5'b10000;
  localparam logic [4:0] VS1_VGMUL = 5'b10001;

  // VXUNARY0 (vs1 field)
  localparam logic [4:0] VS1_VZEXT_VF8 = 5'b00010;
  localparam logic [4:0] VS1_VSEXT_VF8 = 5'b00011;
  localparam logic [4:0] VS1_VZEXT_VF4 = 5'b00100;
  localparam logic [4:0] VS1_VSEXT_VF4 = 5'b00101;
  localparam logic [4:0] VS1_VZEXT_VF2 = 5'b00110;
  localparam logic [4:0] VS1_VSEXT_VF2 = 5'b00111;
  localparam logic [4:0] VS1_VBREV8 = 5'b01000;
  localparam logic [4:0] VS1_VREV8 = 5'b01001;
  localparam logic [4:0] VS1_VBREV = 5'b01010;
  localparam logic [4:0] VS1_VCLZ = 5'b01100;
  localparam logic [4:0] VS1_VCTZ = 5'b01101;
  localparam logic [4:0] VS1_VCPOP_V = 5'b01110;

  // VMUNARY0 (vs1 field)
  localparam logic [4:0] VS1_VMSBF = 5'b00001;
  localparam logic [4:0] VS1_VMSOF = 5'b00010;
  localparam logic [4:0] VS1_VMSIF = 5'b00011;
  localparam logic [4:0] VS1_VIOTA = 5'b10000;
  localparam logic [4:0] VS1_VID = 5'b10001;

  // VFUNARY0 (vs1 field)
  localparam logic [4:0] VS1_VFCVT_XU_F = 5'b00000;
  localparam logic [4:0] VS1_VFCVT_X_F = 5'b00001;
  localparam logic [4:0] VS1_VFCVT_F_XU = 5'b00010;
  localparam logic [4:0] VS1_VFCVT_F_X = 5'b00011;
  localparam logic [4:0] VS1_VFCVT_RTZ_XU_F = 5'b00110;
  localparam logic [4:0] VS1_VFCVT_RTZ_X_F = 5'b00111;
  localparam logic [4:0] VS1_VFWCVT_XU_F = 5'b01000;
  localparam logic [4:0] VS1_VFWCVT_X_F = 5'b01001;
  localparam logic [4:0] VS1_VFWCVT_F_XU = 5'b01010;
  localparam logic [4:0] VS1_VFWCVT_F_X = 5'b01011;
  localparam logic [4:0] VS1_VFWCVT_F_F = 5'b01100;
  localparam logic [4:0] VS1_VFWCVTBF16_F_F = 5'b01101;
  localparam logic [4:0] VS1_VFWCVT_RTZ_XU_F = 5'b01110;
  localparam logic [4:0] VS1_VFWCVT_RTZ_X_F = 5'b01111;
  localparam logic [4:0] VS1_VFNCVT_XU_F = 5'b10000;
  localparam logic [4:0] VS1_VFNCVT_X_F = 5'b10001;
  localparam logic [4:0] VS1_VFNCVT_F_XU = 5'b10010;
  localparam logic [4:0] VS1_VFNCVT_F_X = 5'b10011;
  localparam logic [4:0] VS1_VFNCVT_F_F = 5'b10100;
  localparam logic [4:0] VS1_VFNCVTBF16_F_F = 5'b11101;
  localparam logic [4:0] VS1_VFNCVT_ROD_F_F = 5'b10101;
  localparam logic [4:0] VS1_VFNCVT_RTZ_XU_F = 5'b10110;
  localparam logic [4:0] VS1_VFNCVT_RTZ_X_F = 5'b10111;

  // VFUNARY1 (vs1 field)
  localparam logic [4:0] VS1_VFSQRT = 5'b00000;
  localparam logic [4:0] VS1_VFRSQRT7 = 5'b00100;
  localparam logic [4:0] VS1_VFREC7 = 5'b00101;
  localparam logic [4:0] VS1_VFCLASS = 5'b10000;

  // Memory addressing modes (mop)
  localparam logic [1:0] MOP_UNIT = 2'b00;
  localparam logic [1:0] MOP_INDEXED_UNORD = 2'b01;
  localparam logic [1:0] MOP_STRIDED = 2'b10;
  localparam logic [1:0] MOP_INDEXED_ORD = 2'b11;

  // Unit-stride variants (lumop and sumop)
  localparam logic [4:0] UMOP_UNIT = 5'b00000;
  localparam logic [4:0] UMOP_WHOLE = 5'b01000;
  localparam logic [4:0] UMOP_MASK = 5'b01011;
  localparam logic [4:0] UMOP_FOF = 5'b10000;

  // Vector memory width field
  localparam logic [2:0] WIDTH_E8 = 3'b000;
  localparam logic [2:0] WIDTH_E16 = 3'b101;
  localparam logic [2:0] WIDTH_E32 = 3'b110;
  localparam logic [2:0] WIDTH_E64 = 3'b111;

  // vsetvl* forms (insn[31:30])
  localparam logic [1:0] VSET_VSETIVLI = 2'b11;
  localparam logic [1:0] VSET_VSETVL = 2'b10;

  // vtype fields
  localparam int unsigned VTYPE_VLMUL_LSB = 0;
  localparam int unsigned VTYPE_VSEW_LSB = 3;
  localparam int unsigned VTYPE_VTA_BIT = 6;
  localparam int unsigned VTYPE_VMA_BIT = 7;
  localparam int unsigned VTYPE_VILL_BIT = 63;

  // CSR instruction funct3
  localparam logic [2:0] CSR_F3_RW = 3'b001;
  localparam logic [2:0] CSR_F3_RS = 3'b010;
  localparam logic [2:0] CSR_F3_RC = 3'b011;
  localparam logic [2:0] CSR_F3_RWI = 3'b101;
  localparam logic [2:0] CSR_F3_RSI = 3'b110;
  localparam logic [2:0] CSR_F3_RCI = 3'b111;

  // CSR numbers
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_SPWERRADDR = 12'h7C0;
  localparam logic [11:0] CSR_SPWERRINFO = 12'h7C1;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;

  // fcsr and vcsr fields
  localparam int unsigned FCSR_FRM_LSB = 5;
  localparam int unsigned VCSR_VXRM_LSB = 1;
  localparam int unsigned VCSR_VXSAT_BIT = 0;

  // spwerrinfo fields
  localparam int unsigned ERRINFO_VALID_BIT = 0;
  localparam int unsigned ERRINFO_OVERFLOW_BIT = 1;
  localparam int unsigned ERRINFO_IS_WRITE_BIT = 2;
  localparam int unsigned ERRINFO_RESP_LSB = 3;
  localparam int unsigned ERRINFO_TAG_LSB = 8;

endpackage

// Reference decode and legality

package spw_ref_dec_pkg;

  localparam int unsigned REF_VLEN = 512;
  localparam int unsigned REF_VLENB = REF_VLEN / 8;
  localparam int unsigned REF_ELEN = 64;

  // Writable bits of vstart, enough for the largest element index
  localparam int unsigned VSTART_MASK = REF_VLEN - 1;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP-V minor opcodes
  localparam logic [2:0] OPIVV = 3'd0;
  localparam logic [2:0] OPFVV = 3'd1;
  localparam logic [2:0] OPMVV = 3'd2;
  localparam logic [2:0] OPIVI = 3'd3;
  localparam logic [2:0] OPIVX = 3'd4;
  localparam logic [2:0] OPFVF = 3'd5;
  localparam logic [2:0] OPMVX = 3'd6;
  localparam logic [2:0] OPCFG = 3'd7;

  // Forwarded CSRs
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;
  localparam logic [11:0] CSR_SPWERRADDR = 12'h7C0;
  localparam logic [11:0] CSR_SPWERRINFO = 12'h7C1;

  localparam logic [63:0] VTYPE_VILL = 64'h8000_0000_0000_0000;

  typedef enum logic [2:0] {
    GRP_ILLEGAL,
    GRP_CSR,
    GRP_CFG,
    GRP_LOAD,
    GRP_STORE,
    GRP_ARITH
  } grp_e;

  // Operand shape relative to SEW and LMUL
  typedef enum logic [3:0] {
    OPND_NONE,
    OPND_SEW,
    OPND_WIDE,
    OPND_EXT2,
    OPND_EXT4,
    OPND_EXT8,
    OPND_MASK,
    OPND_ELEM,
    OPND_WIDE_ELEM,
    OPND_EI16,
    OPND_WHOLE
  } opnd_e;

  typedef enum logic [7:0] {
    OP_NONE,
    // integer
    OP_ADD,
    OP_SUB,
    OP_RSUB,
    OP_MINU,
    OP_MIN,
    OP_MAXU,
    OP_MAX,
    OP_AND,
    OP_OR,
    OP_XOR,
    OP_SLL,
    OP_SRL,
    OP_SRA,
    OP_ADC,
    OP_MADC,
    OP_SBC,
    OP_MSBC,
    OP_MERGE,
    OP_MV,
    OP_MSEQ,
    OP_MSNE,
    OP_MSLTU,
    OP_MSLT,
    OP_MSLEU,
    OP_MSLE,
    OP_MSGTU,
    OP_MSGT,
    OP_WADDU,
    OP_WADD,
    OP_WSUBU,
    OP_WSUB,
    OP_WADDU_W,
    OP_WADD_W,
    OP_WSUBU_W,
    OP_WSUB_W,
    OP_ZEXT,
    OP_SEXT,
    OP_NSRL,
    OP_NSRA,
    OP_MUL,
    OP_MULH,
    OP_MULHU,
    OP_MULHSU,
    OP_MACC,
    OP_NMSAC,
    OP_MADD,
    OP_NMSUB,
    OP_WMUL,
    OP_WMULU,
    OP_WMULSU,
    OP_WMACCU,
    OP_WMACC,
    OP_WMACCSU,
    OP_WMACCUS,
    OP_DIVU,
    OP_DIV,
    OP_REMU,
    OP_REM,
    // fixed point
    OP_SADDU,
    OP_SADD,
    OP_SSUBU,
    OP_SSUB,
    OP_AADDU,
    OP_AADD,
    OP_ASUBU,
    OP_ASUB,
    OP_SMUL,
    OP_SSRL,
    OP_SSRA,
    OP_NCLIPU,
    OP_NCLIP,
    // integer reductions
    OP_REDSUM,
    OP_REDAND,
    OP_REDOR,
    OP_REDXOR,
    OP_REDMINU,
    OP_REDMIN,
    OP_REDMAXU,
    OP_REDMAX,
    OP_WREDSUMU,
    OP_WREDSUM,
    // mask
    OP_MANDN,
    OP_MAND,
    OP_MOR,
    OP_MXOR,
    OP_MORN,
    OP_MNAND,
    OP_MNOR,
    OP_MXNOR,
    OP_CPOP,
    OP_FIRST,
    OP_MSBF,
    OP_MSOF,
    OP_MSIF,
    OP_IOTA,
    OP_ID,
    // moves and permutes
    OP_MV_X_S,
    OP_MV_S_X,
    OP_FMV_F_S,
    OP_FMV_S_F,
    OP_MV_NR,
    OP_SLIDEUP,
    OP_SLIDEDOWN,
    OP_SLIDE1UP,
    OP_SLIDE1DOWN,
    OP_FSLIDE1UP,
    OP_FSLIDE1DOWN,
    OP_RGATHER,
    OP_RGATHEREI16,
    OP_COMPRESS,
    // floating point
    OP_FADD,
    OP_FSUB,
    OP_FRSUB,
    OP_FMIN,
    OP_FMAX,
    OP_FSGNJ,
    OP_FSGNJN,
    OP_FSGNJX,
    OP_FMERGE,
    OP_FMV,
    OP_MFEQ,
    OP_MFLE,
    OP_MFLT,
    OP_MFNE,
    OP_MFGT,
    OP_MFGE,
    OP_FDIV,
    OP_FRDIV,
    OP_FMUL,
    OP_FMADD,
    OP_FNMADD,
    OP_FMSUB,
    OP_FNMSUB,
    OP_FMACC,
    OP_FNMACC,
    OP_FMSAC,
    OP_FNMSAC,
    OP_FWADD,
    OP_FWSUB,
    OP_FWADD_W,
    OP_FWSUB_W,
    OP_FWMUL,
    OP_FWMACC,
    OP_FWNMACC,
    OP_FWMSAC,
    OP_FWNMSAC,
    OP_FSQRT,
    OP_FRSQRT7,
    OP_FREC7,
    OP_FCLASS,
    OP_FCVT_XU_F,
    OP_FCVT_X_F,
    OP_FCVT_F_XU,
    OP_FCVT_F_X,
    OP_FCVT_RTZ_XU_F,
    OP_FCVT_RTZ_X_F,
    OP_FWCVT_XU_F,
    OP_FWCVT_X_F,
    OP_FWCVT_F_XU,
    OP_FWCVT_F_X,
    OP_FWCVT_F_F,
    OP_FWCVT_RTZ_XU_F,
    OP_FWCVT_RTZ_X_F,
    OP_FNCVT_XU_F,
    OP_FNCVT_X_F,
    OP_FNCVT_F_XU,
    OP_FNCVT_F_X,
    OP_FNCVT_F_F,
    OP_FNCVT_ROD_F_F,
    OP_FNCVT_RTZ_XU_F,
    OP_FNCVT_RTZ_X_F,
    OP_FREDUSUM,
    OP_FREDOSUM,
    OP_FREDMIN,
    OP_FREDMAX,
    OP_FWREDUSUM,
    OP_FWREDOSUM,
    // BF16
    OP_FWCVTBF16_F_F,
    OP_FNCVTBF16_F_F,
    OP_FWMACCBF16,
    // Zvbb and Zvbc
    OP_ANDN,
    OP_BREV,
    OP_BREV8,
    OP_REV8,
    OP_CLZ,
    OP_CTZ,
    OP_CPOP_V,
    OP_ROL,
    OP_ROR,
    OP_WSLL,
    OP_CLMUL,
    OP_CLMULH
  } op_e;

  typedef enum logic [2:0] {
    SRC_VV,
    SRC_VX,
    SRC_VI,
    SRC_VF
  } src_e;

  typedef enum logic [2:0] {
    MEM_UNIT,
    MEM_STRIDED,
    MEM_INDEXED,
    MEM_WHOLE,
    MEM_MASK,
    MEM_FOF
  } mem_e;

  typedef struct packed {
    grp_e grp;
    op_e op;
    src_e src;
    opnd_e vd;
    opnd_e vs2;
    opnd_e vs1;
    logic [4:0] vd_reg;
    logic [4:0] vs2_reg;
    logic [4:0] vs1_reg;
    logic vm;
    // FP element width limits in bits, zero for integer
    logic [6:0] fp_min_sew;
    logic [6:0] fp_max_sew;
    // integer element width limits in bits
    logic [6:0] min_sew;
    logic [6:0] max_sew;
    logic rounds;
    logic vstart_zero;
    logic no_overlap_vs2;
    logic no_overlap_vs1;
    logic no_overlap_v0;
    logic masked_only;
    logic unmasked_only;
    // memory fields
    mem_e mode;
    logic [3:0] nfields;
    logic [3:0] mem_eew_log2;
    // CSR fields
    logic [11:0] csr;
    logic csr_write;
    // whole-register move count
    logic [3:0] nreg;
  } dec_t;

  // Decode and legality functions, kept in a class so that the simulator never inlines them
  class ref_dec;

    // vtype fields
    static function int sew_log2(input logic [63:0] vtype);
      return int'(vtype[5:3]);
    endfunction

    static function int lmul_log2(input logic [63:0] vtype);
      return int'($signed(vtype[2:0]));
    endfunction

    static function int vlmax_of(input logic [63:0] vtype);
      int shift;
      shift = $clog2(REF_VLEN) - 3 - sew_log2(vtype) + lmul_log2(vtype);
      return (shift < 0) ? 0 : (1 << shift);
    endfunction

    // Check a vtype value as vsetvl* would write it
    static function bit vtype_supported(input logic [63:0] value);
      int sew_bits;
      if (value[63]) return 0;
      if (value[62:8] != 0) return 0;
      if (value[5]) return 0;
      if (value[2:0] == 3'b100) return 0;
      sew_bits = 8 << value[4:3];

      // Fractional LMUL needs SEW <= LMUL * ELEN
      if (value[2]) begin
        if (sew_bits > (int'(REF_ELEN) >> (8 - int'(value[2:0])))) return 0;
      end
      return 1;
    endfunction

    // Encoding-level decode, independent of vtype
    static function dec_t decode(input logic [31:0] insn);
      dec_t d;
      logic [2:0] funct3;
      logic [4:0] field1;
      d = '0;
      d.grp = GRP_ILLEGAL;
      d.op = OP_NONE;
      d.vd_reg = insn[11:7];
      d.vs1_reg = insn[19:15];
      d.vs2_reg = insn[24:20];
      d.vm = insn[25];
      d.vd = OPND_NONE;
      d.vs2 = OPND_NONE;
      d.vs1 = OPND_NONE;
      d.min_sew = 8;
      d.max_sew = 64;
      funct3 = insn[14:12];
      field1 = insn[19:15];

      case (insn[6:0])
        OPC_SYSTEM: begin
          if (funct3 != 3'd0 && funct3 != 3'd4) begin
            d.grp = GRP_CSR;
            d.csr = insn[31:20];
            d.csr_write = (funct3[1:0] == 2'b01) || (field1 != 0);
          end
        end

        OPC_LOAD_FP, OPC_STORE_FP: decode_mem(insn, d);

        OPC_OP_V: begin
          if (funct3 == OPCFG) begin
            if (!insn[31] || insn[31:30] == 2'b11 || insn[30:25] == 6'd0) d.grp = GRP_CFG;
          end else begin
            decode_arith(insn, d);
          end
        end

        default: d.grp = GRP_ILLEGAL;
      endcase
      return d;
    endfunction

    // Loads and stores
    static function void decode_mem(input logic [31:0] insn, inout dec_t d);
      logic [2:0] width;
      logic [4:0] umop;
      logic [1:0] mop;
      bit is_store;
      is_store = (insn[6:0] == OPC_STORE_FP);
      width = insn[14:12];
      mop = insn[27:26];
      umop = insn[24:20];
      d.nfields = 4'(insn[31:29]) + 4'd1;
      case (width)
        3'b000:  d.mem_eew_log2 = 0;
        3'b101:  d.mem_eew_log2 = 1;
        3'b110:  d.mem_eew_log2 = 2;
        3'b111:  d.mem_eew_log2 = 3;
        default: return;
      endcase
      if (insn[28]) return;
      d.grp = is_store ? GRP_STORE : GRP_LOAD;
      case (mop)
        2'b00: begin
          case (umop)
            5'b00000: d.mode = MEM_UNIT;
            5'b01000: d.mode = MEM_WHOLE;
            5'b01011: d.mode = MEM_MASK;
            5'b10000: d.mode = is_store ? MEM_UNIT : MEM_FOF;
            default:  d.grp = GRP_ILLEGAL;
          endcase
          if (is_store && umop == 5'b10000) d.grp = GRP_ILLEGAL;
        end
        2'b10:   d.mode = MEM_STRIDED;
        default: d.mode = MEM_INDEXED;
      endcase

      // Whole-register and mask accesses are unmasked with fixed shapes
      if (d.mode == MEM_WHOLE) begin
        if (!insn[25]) d.grp = GRP_ILLEGAL;
        if (!(d.nfields inside {4'd1, 4'd2, 4'd4, 4'd8})) d.grp = GRP_ILLEGAL;
        if (is_store && width != 3'b000) d.grp = GRP_ILLEGAL;
      end
      if (d.mode == MEM_MASK) begin
        if (!insn[25] || width != 3'b000 || d.nfields != 1) d.grp = GRP_ILLEGAL;
      end
    endfunction

    // Set the common shape of a single-width operation
    static function void shape(inout dec_t d, input opnd_e vd, input opnd_e vs2, input opnd_e vs1);
      d.vd  = vd;
      d.vs2 = vs2;
      d.vs1 = vs1;
    endfunction

    // OP-V arithmetic
    static function void decode_arith(input logic [31:0] insn, inout dec_t d);
      logic [5:0] f6;
      logic [2:0] f3;
      logic [4:0] rs1;
      logic [4:0] rs2;
      bit vv;
      bit vi;
      opnd_e src1;
      op_e op;
      f6  = insn[31:26];
      f3  = insn[14:12];
      rs1 = insn[19:15];
      rs2 = insn[24:20];
      op  = OP_NONE;
      case (f3)
        OPIVV, OPMVV, OPFVV: d.src = SRC_VV;
        OPIVI: d.src = SRC_VI;
        OPFVF: d.src = SRC_VF;
        default: d.src = SRC_VX;
      endcase
      vv   = (f3 == OPIVV);
      vi   = (f3 == OPIVI);
      src1 = (d.src == SRC_VV) ? OPND_SEW : OPND_NONE;

      // Integer OPIVV, OPIVX, OPIVI
      if (f3 inside {OPIVV, OPIVX, OPIVI}) begin
        case (f6)
          6'b000000: op = OP_ADD;
          6'b000001: if (!vi) op = OP_ANDN;
          6'b000010: if (!vi) op = OP_SUB;
          6'b000011: if (!vv) op = OP_RSUB;
          6'b000100: if (!vi) op = OP_MINU;
          6'b000101: if (!vi) op = OP_MIN;
          6'b000110: if (!vi) op = OP_MAXU;
          6'b000111: if (!vi) op = OP_MAX;
          6'b001001: op = OP_AND;
          6'b001010: op = OP_OR;
          6'b001011: op = OP_XOR;
          6'b001100: op = OP_RGATHER;
          6'b001110: op = vv ? OP_RGATHEREI16 : OP_SLIDEUP;
          6'b001111: if (!vv) op = OP_SLIDEDOWN;
          6'b010000: op = OP_ADC;
          6'b010001: op = OP_MADC;
          6'b010010: if (!vi) op = OP_SBC;
          6'b010011: if (!vi) op = OP_MSBC;
          6'b010100: op = OP_ROR;
          6'b010101: op = vi ? OP_ROR : OP_ROL;
          6'b010111: op = insn[25] ? OP_MV : OP_MERGE;
          6'b011000: op = OP_MSEQ;
          6'b011001: op = OP_MSNE;
          6'b011010: if (!vi) op = OP_MSLTU;
          6'b011011: if (!vi) op = OP_MSLT;
          6'b011100: op = OP_MSLEU;
          6'b011101: op = OP_MSLE;
          6'b011110: if (!vv) op = OP_MSGTU;
          6'b011111: if (!vv) op = OP_MSGT;
          6'b100000: op = OP_SADDU;
          6'b100001: op = OP_SADD;
          6'b100010: if (!vi) op = OP_SSUBU;
          6'b100011: if (!vi) op = OP_SSUB;
          6'b100101: op = OP_SLL;
          6'b100111: op = vi ? OP_MV_NR : OP_SMUL;
          6'b101000: op = OP_SRL;
          6'b101001: op = OP_SRA;
          6'b101010: op = OP_SSRL;
          6'b101011: op = OP_SSRA;
          6'b101100: op = OP_NSRL;
          6'b101101: op = OP_NSRA;
          6'b101110: op = OP_NCLIPU;
          6'b101111: op = OP_NCLIP;
          6'b110000: if (vv) op = OP_WREDSUMU;
          6'b110001: if (vv) op = OP_WREDSUM;
          6'b110101: op = OP_WSLL;
          default:   op = OP_NONE;
        endcase
      end

      // Integer OPMVV, OPMVX
      if (f3 inside {OPMVV, OPMVX}) begin
        vv = (f3 == OPMVV);
        case (f6)
          6'b000000: if (vv) op = OP_REDSUM;
          6'b000001: if (vv) op = OP_REDAND;
          6'b000010: if (vv) op = OP_REDOR;
          6'b000011: if (vv) op = OP_REDXOR;
          6'b000100: if (vv) op = OP_REDMINU;
          6'b000101: if (vv) op = OP_REDMIN;
          6'b000110: if (vv) op = OP_REDMAXU;
          6'b000111: if (vv) op = OP_REDMAX;
          6'b001000: op = OP_AADDU;
          6'b001001: op = OP_AADD;
          6'b001010: op = OP_ASUBU;
          6'b001011: op = OP_ASUB;
          6'b001100: op = OP_CLMUL;
          6'b001101: op = OP_CLMULH;
          6'b001110: if (!vv) op = OP_SLIDE1UP;
          6'b001111: if (!vv) op = OP_SLIDE1DOWN;
          6'b010000: begin
            if (vv) begin
              case (rs1)
                5'b00000: op = OP_MV_X_S;
                5'b10000: op = OP_CPOP;
                5'b10001: op = OP_FIRST;
                default:  op = OP_NONE;
              endcase
            end else if (rs2 == 5'd0) begin
              op = OP_MV_S_X;
            end
          end
          6'b010010: begin
            if (vv) begin
              case (rs1)
                5'b00010: op = OP_ZEXT;
                5'b00011: op = OP_SEXT;
                5'b00100: op = OP_ZEXT;
                5'b00101: op = OP_SEXT;
                5'b00110: op = OP_ZEXT;
                5'b00111: op = OP_SEXT;
                5'b01000: op = OP_BREV8;
                5'b01001: op = OP_REV8;
                5'b01010: op = OP_BREV;
                5'b01100: op = OP_CLZ;
                5'b01101: op = OP_CTZ;
                5'b01110: op = OP_CPOP_V;
                default:  op = OP_NONE;
              endcase
            end
          end
          6'b010100: begin
            if (vv) begin
              case (rs1)
                5'b00001: op = OP_MSBF;
                5'b00010: op = OP_MSOF;
                5'b00011: op = OP_MSIF;
                5'b10000: op = OP_IOTA;
                5'b10001: op = OP_ID;
                default:  op = OP_NONE;
              endcase
            end
          end
          6'b010111: if (vv) op = OP_COMPRESS;
          6'b011000: if (vv) op = OP_MANDN;
          6'b011001: if (vv) op = OP_MAND;
          6'b011010: if (vv) op = OP_MOR;
          6'b011011: if (vv) op = OP_MXOR;
          6'b011100: if (vv) op = OP_MORN;
          6'b011101: if (vv) op = OP_MNAND;
          6'b011110: if (vv) op = OP_MNOR;
          6'b011111: if (vv) op = OP_MXNOR;
          6'b100000: op = OP_DIVU;
          6'b100001: op = OP_DIV;
          6'b100010: op = OP_REMU;
          6'b100011: op = OP_REM;
          6'b100100: op = OP_MULHU;
          6'b100101: op = OP_MUL;
          6'b100110: op = OP_MULHSU;
          6'b100111: op = OP_MULH;
          6'b101001: op = OP_MADD;
          6'b101011: op = OP_NMSUB;
          6'b101101: op = OP_MACC;
          6'b101111: op = OP_NMSAC;
          6'b110000: op = OP_WADDU;
          6'b110001: op = OP_WADD;
          6'b110010: op = OP_WSUBU;
          6'b110011: op = OP_WSUB;
          6'b110100: op = OP_WADDU_W;
          6'b110101: op = OP_WADD_W;
          6'b110110: op = OP_WSUBU_W;
          6'b110111: op = OP_WSUB_W;
          6'b111000: op = OP_WMULU;
          6'b111010: op = OP_WMULSU;
          6'b111011: op = OP_WMUL;
          6'b111100: op = OP_WMACCU;
          6'b111101: op = OP_WMACC;
          6'b111110: if (!vv) op = OP_WMACCUS;
          6'b111111: op = OP_WMACCSU;
          default:   op = OP_NONE;
        endcase
      end

      // Floating point OPFVV, OPFVF
      if (f3 inside {OPFVV, OPFVF}) begin
        vv = (f3 == OPFVV);
        case (f6)
          6'b000000: op = OP_FADD;
          6'b000001: if (vv) op = OP_FREDUSUM;
          6'b000010: op = OP_FSUB;
          6'b000011: if (vv) op = OP_FREDOSUM;
          6'b000100: op = OP_FMIN;
          6'b000101: if (vv) op = OP_FREDMIN;
          6'b000110: op = OP_FMAX;
          6'b000111: if (vv) op = OP_FREDMAX;
          6'b001000: op = OP_FSGNJ;
          6'b001001: op = OP_FSGNJN;
          6'b001010: op = OP_FSGNJX;
          6'b001110: if (!vv) op = OP_FSLIDE1UP;
          6'b001111: if (!vv) op = OP_FSLIDE1DOWN;
          6'b010000: begin
            if (vv && rs1 == 5'd0) op = OP_FMV_F_S;
            if (!vv && rs2 == 5'd0) op = OP_FMV_S_F;
          end
          6'b010010: begin
            if (vv) begin
              case (rs1)
                5'b00000: op = OP_FCVT_XU_F;
                5'b00001: op = OP_FCVT_X_F;
                5'b00010: op = OP_FCVT_F_XU;
                5'b00011: op = OP_FCVT_F_X;
                5'b00110: op = OP_FCVT_RTZ_XU_F;
                5'b00111: op = OP_FCVT_RTZ_X_F;
                5'b01000: op = OP_FWCVT_XU_F;
                5'b01001: op = OP_FWCVT_X_F;
                5'b01010: op = OP_FWCVT_F_XU;
                5'b01011: op = OP_FWCVT_F_X;
                5'b01100: op = OP_FWCVT_F_F;
                5'b01101: op = OP_FWCVTBF16_F_F;
                5'b01110: op = OP_FWCVT_RTZ_XU_F;
                5'b01111: op = OP_FWCVT_RTZ_X_F;
                5'b10000: op = OP_FNCVT_XU_F;
                5'b10001: op = OP_FNCVT_X_F;
                5'b10010: op = OP_FNCVT_F_XU;
                5'b10011: op = OP_FNCVT_F_X;
                5'b10100: op = OP_FNCVT_F_F;
                5'b10101: op = OP_FNCVT_ROD_F_F;
                5'b10110: op = OP_FNCVT_RTZ_XU_F;
                5'b10111: op = OP_FNCVT_RTZ_X_F;
                5'b11101: op = OP_FNCVTBF16_F_F;
                default:  op = OP_NONE;
              endcase
            end
          end
          6'b010011: begin
            if (vv) begin
              case (rs1)
                5'b00000: op = OP_FSQRT;
                5'b00100: op = OP_FRSQRT7;
                5'b00101: op = OP_FREC7;
                5'b10000: op = OP_FCLASS;
                default:  op = OP_NONE;
              endcase
            end
          end
          6'b010111: if (!vv) op = insn[25] ? OP_FMV : OP_FMERGE;
          6'b011000: op = OP_MFEQ;
          6'b011001: op = OP_MFLE;
          6'b011011: op = OP_MFLT;
          6'b011100: op = OP_MFNE;
          6'b011101: if (!vv) op = OP_MFGT;
          6'b011111: if (!vv) op = OP_MFGE;
          6'b100000: op = OP_FDIV;
          6'b100001: if (!vv) op = OP_FRDIV;
          6'b100100: op = OP_FMUL;
          6'b100111: if (!vv) op = OP_FRSUB;
          6'b101000: op = OP_FMADD;
          6'b101001: op = OP_FNMADD;
          6'b101010: op = OP_FMSUB;
          6'b101011: op = OP_FNMSUB;
          6'b101100: op = OP_FMACC;
          6'b101101: op = OP_FNMACC;
          6'b101110: op = OP_FMSAC;
          6'b101111: op = OP_FNMSAC;
          6'b110000: op = OP_FWADD;
          6'b110001: if (vv) op = OP_FWREDUSUM;
          6'b110010: op = OP_FWSUB;
          6'b110011: if (vv) op = OP_FWREDOSUM;
          6'b110100: op = OP_FWADD_W;
          6'b110110: op = OP_FWSUB_W;
          6'b111000: op = OP_FWMUL;
          6'b111011: op = OP_FWMACCBF16;
          6'b111100: op = OP_FWMACC;
          6'b111101: op = OP_FWNMACC;
          6'b111110: op = OP_FWMSAC;
          6'b111111: op = OP_FWNMSAC;
          default:   op = OP_NONE;
        endcase
      end

      if (op == OP_NONE) return;
      d.grp = GRP_ARITH;
      d.op  = op;

      // Operand shapes and per-class rules
      case (op)
        OP_ADD, OP_SUB, OP_RSUB, OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_AND, OP_OR, OP_XOR,
        OP_SLL, OP_SRL, OP_SRA, OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_AADDU, OP_AADD,
        OP_ASUBU, OP_ASUB, OP_SMUL, OP_SSRL, OP_SSRA, OP_MUL, OP_MULH, OP_MULHU, OP_MULHSU,
        OP_DIVU, OP_DIV, OP_REMU, OP_REM:
        shape(d, OPND_SEW, OPND_SEW, src1);

        OP_MACC, OP_NMSAC, OP_MADD, OP_NMSUB: shape(d, OPND_SEW, OPND_SEW, src1);

        OP_ANDN, OP_ROL, OP_ROR: shape(d, OPND_SEW, OPND_SEW, src1);

        OP_BREV, OP_BREV8, OP_REV8, OP_CLZ, OP_CTZ, OP_CPOP_V:
        shape(d, OPND_SEW, OPND_SEW, OPND_NONE);

        // vwsll takes every widening rule of vwaddu
        OP_WSLL: begin
          shape(d, OPND_WIDE, OPND_SEW, src1);
          d.max_sew = 32;
        end

        // Zvbc is defined only at SEW 64
        OP_CLMUL, OP_CLMULH: begin
          shape(d, OPND_SEW, OPND_SEW, src1);
          d.min_sew = 64;
        end

        OP_ADC, OP_SBC: begin
          shape(d, OPND_SEW, OPND_SEW, src1);
          d.masked_only = 1;
        end

        OP_MADC, OP_MSBC: shape(d, OPND_MASK, OPND_SEW, src1);

        OP_MERGE: begin
          shape(d, OPND_SEW, OPND_SEW, src1);
          d.masked_only = 1;
        end

        OP_MV: begin
          shape(d, OPND_SEW, OPND_NONE, src1);
          if (rs2 != 5'd0) d.grp = GRP_ILLEGAL;
        end

        OP_MSEQ, OP_MSNE, OP_MSLTU, OP_MSLT, OP_MSLEU, OP_MSLE, OP_MSGTU, OP_MSGT:
        shape(d, OPND_MASK, OPND_SEW, src1);

        OP_WADDU, OP_WADD, OP_WSUBU, OP_WSUB, OP_WMUL, OP_WMULU, OP_WMULSU, OP_WMACCU, OP_WMACC,
        OP_WMACCSU, OP_WMACCUS: begin
          shape(d, OPND_WIDE, OPND_SEW, src1);
          d.max_sew = 32;
        end

        OP_WADDU_W, OP_WADD_W, OP_WSUBU_W, OP_WSUB_W: begin
          shape(d, OPND_WIDE, OPND_WIDE, src1);
          d.max_sew = 32;
        end

        OP_ZEXT, OP_SEXT: begin
          case (rs1[2:1])
            2'b01: begin
              shape(d, OPND_SEW, OPND_EXT8, OPND_NONE);
              d.min_sew = 64;
            end
            2'b10: begin
              shape(d, OPND_SEW, OPND_EXT4, OPND_NONE);
              d.min_sew = 32;
            end
            default: begin
              shape(d, OPND_SEW, OPND_EXT2, OPND_NONE);
              d.min_sew = 16;
            end
          endcase
        end

        OP_NSRL, OP_NSRA, OP_NCLIPU, OP_NCLIP: begin
          shape(d, OPND_SEW, OPND_WIDE, src1);
          d.max_sew = 32;
        end

        OP_REDSUM, OP_REDAND, OP_REDOR, OP_REDXOR, OP_REDMINU, OP_REDMIN, OP_REDMAXU, OP_REDMAX:
        begin
          shape(d, OPND_ELEM, OPND_SEW, OPND_ELEM);
          d.vstart_zero = 1;
        end

        OP_WREDSUMU, OP_WREDSUM: begin
          shape(d, OPND_WIDE_ELEM, OPND_SEW, OPND_WIDE_ELEM);
          d.vstart_zero = 1;
          d.max_sew = 32;
        end

        OP_MANDN, OP_MAND, OP_MOR, OP_MXOR, OP_MORN, OP_MNAND, OP_MNOR, OP_MXNOR: begin
          shape(d, OPND_MASK, OPND_MASK, OPND_MASK);
          d.unmasked_only = 1;
        end

        OP_CPOP, OP_FIRST: begin
          shape(d, OPND_NONE, OPND_MASK, OPND_NONE);
          d.vstart_zero = 1;
        end

        OP_MSBF, OP_MSOF, OP_MSIF: begin
          shape(d, OPND_MASK, OPND_MASK, OPND_NONE);
          d.vstart_zero = 1;
          d.no_overlap_vs2 = 1;
          d.no_overlap_v0 = 1;
        end

        OP_IOTA: begin
          shape(d, OPND_SEW, OPND_MASK, OPND_NONE);
          d.vstart_zero = 1;
          d.no_overlap_vs2 = 1;
        end

        OP_ID: begin
          shape(d, OPND_SEW, OPND_NONE, OPND_NONE);
          if (rs2 != 5'd0) d.grp = GRP_ILLEGAL;
        end

        OP_MV_X_S: begin
          shape(d, OPND_NONE, OPND_ELEM, OPND_NONE);
          d.unmasked_only = 1;
        end

        OP_MV_S_X: begin
          shape(d, OPND_ELEM, OPND_NONE, OPND_NONE);
          d.unmasked_only = 1;
        end

        OP_FMV_F_S: begin
          shape(d, OPND_NONE, OPND_ELEM, OPND_NONE);
          d.unmasked_only = 1;
          d.fp_min_sew = 16;
          d.fp_max_sew = 64;
        end

        OP_FMV_S_F: begin
          shape(d, OPND_ELEM, OPND_NONE, OPND_NONE);
          d.unmasked_only = 1;
          d.fp_min_sew = 16;
          d.fp_max_sew = 64;
        end

        OP_MV_NR: begin
          shape(d, OPND_WHOLE, OPND_WHOLE, OPND_NONE);
          d.unmasked_only = 1;
          d.nreg = 4'(rs1) + 4'd1;
          if (!(rs1 inside {5'd0, 5'd1, 5'd3, 5'd7})) d.grp = GRP_ILLEGAL;
        end

        OP_SLIDEUP, OP_SLIDE1UP: begin
          shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
          d.no_overlap_vs2 = 1;
        end

        OP_SLIDEDOWN, OP_SLIDE1DOWN: shape(d, OPND_SEW, OPND_SEW, OPND_NONE);

        OP_FSLIDE1UP: begin
          shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
          d.no_overlap_vs2 = 1;
          d.fp_min_sew = 16;
          d.fp_max_sew = 64;
        end

        OP_FSLIDE1DOWN: begin
          shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
          d.fp_min_sew = 16;
          d.fp_max_sew = 64;
        end

        OP_RGATHER: begin
          shape(d, OPND_SEW, OPND_SEW, src1);
          d.no_overlap_vs2 = 1;
          d.no_overlap_vs1 = 1;
        end

        OP_RGATHEREI16: begin
          shape(d, OPND_SEW, OPND_SEW, OPND_EI16);
          d.no_overlap_vs2 = 1;
          d.no_overlap_vs1 = 1;
        end

        OP_COMPRESS: begin
          shape(d, OPND_SEW, OPND_SEW, OPND_MASK);
          d.vstart_zero = 1;
          d.unmasked_only = 1;
          d.no_overlap_vs2 = 1;
          d.no_overlap_vs1 = 1;
        end

        default: ;
      endcase

      // Floating-point shapes
      if (f3 inside {OPFVV, OPFVF}) begin
        d.fp_min_sew = 16;
        d.fp_max_sew = 64;
        case (op)
          OP_FADD, OP_FSUB, OP_FRSUB, OP_FMUL, OP_FDIV, OP_FRDIV: begin
            shape(d, OPND_SEW, OPND_SEW, src1);
            d.rounds = 1;
          end

          OP_FMIN, OP_FMAX, OP_FSGNJ, OP_FSGNJN, OP_FSGNJX: shape(d, OPND_SEW, OPND_SEW, src1);

          OP_FMADD, OP_FNMADD, OP_FMSUB, OP_FNMSUB, OP_FMACC, OP_FNMACC, OP_FMSAC, OP_FNMSAC: begin
            shape(d, OPND_SEW, OPND_SEW, src1);
            d.rounds = 1;
          end

          OP_FMERGE: begin
            shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
            d.masked_only = 1;
          end

          OP_FMV: begin
            shape(d, OPND_SEW, OPND_NONE, OPND_NONE);
            if (rs2 != 5'd0) d.grp = GRP_ILLEGAL;
          end

          OP_MFEQ, OP_MFLE, OP_MFLT, OP_MFNE, OP_MFGT, OP_MFGE: shape(d, OPND_MASK, OPND_SEW, src1);

          OP_FWADD, OP_FWSUB, OP_FWMUL, OP_FWMACC, OP_FWNMACC, OP_FWMSAC, OP_FWNMSAC: begin
            shape(d, OPND_WIDE, OPND_SEW, src1);
            d.rounds = 1;
            d.fp_max_sew = 32;
          end

          OP_FWADD_W, OP_FWSUB_W: begin
            shape(d, OPND_WIDE, OPND_WIDE, src1);
            d.rounds = 1;
            d.fp_max_sew = 32;
          end

          OP_FSQRT, OP_FREC7: begin
            shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
            d.rounds = 1;
          end

          OP_FRSQRT7, OP_FCLASS: shape(d, OPND_SEW, OPND_SEW, OPND_NONE);

          OP_FCVT_XU_F, OP_FCVT_X_F, OP_FCVT_F_XU, OP_FCVT_F_X: begin
            shape(d, OPND_SEW, OPND_SEW, OPND_NONE);
            d.rounds = 1;
          end

          OP_FCVT_RTZ_XU_F, OP_FCVT_RTZ_X_F: shape(d, OPND_SEW, OPND_SEW, OPND_NONE);

          // Integer to FP widening is exact, and Zvfh allows it from 8 bits
          OP_FWCVT_F_XU, OP_FWCVT_F_X: begin
            shape(d, OPND_WIDE, OPND_SEW, OPND_NONE);
            d.fp_min_sew = 8;
            d.fp_max_sew = 32;
          end

          OP_FWCVT_XU_F, OP_FWCVT_X_F: begin
            shape(d, OPND_WIDE, OPND_SEW, OPND_NONE);
            d.rounds = 1;
            d.fp_max_sew = 32;
          end

          OP_FWCVT_RTZ_XU_F, OP_FWCVT_RTZ_X_F, OP_FWCVT_F_F: begin
            shape(d, OPND_WIDE, OPND_SEW, OPND_NONE);
            d.fp_max_sew = 32;
          end

          // FP to integer narrowing reads f16 at SEW 8
          OP_FNCVT_XU_F, OP_FNCVT_X_F: begin
            shape(d, OPND_SEW, OPND_WIDE, OPND_NONE);
            d.rounds = 1;
            d.fp_min_sew = 8;
            d.fp_max_sew = 32;
          end

          OP_FNCVT_RTZ_XU_F, OP_FNCVT_RTZ_X_F: begin
            shape(d, OPND_SEW, OPND_WIDE, OPND_NONE);
            d.fp_min_sew = 8;
            d.fp_max_sew = 32;
          end

          OP_FNCVT_F_XU, OP_FNCVT_F_X, OP_FNCVT_F_F: begin
            shape(d, OPND_SEW, OPND_WIDE, OPND_NONE);
            d.rounds = 1;
            d.fp_max_sew = 32;
          end

          OP_FNCVT_ROD_F_F: begin
            shape(d, OPND_SEW, OPND_WIDE, OPND_NONE);
            d.fp_max_sew = 32;
          end

          OP_FREDUSUM, OP_FREDOSUM: begin
            shape(d, OPND_ELEM, OPND_SEW, OPND_ELEM);
            d.rounds = 1;
            d.vstart_zero = 1;
          end

          OP_FREDMIN, OP_FREDMAX: begin
            shape(d, OPND_ELEM, OPND_SEW, OPND_ELEM);
            d.vstart_zero = 1;
          end

          OP_FWREDUSUM, OP_FWREDOSUM: begin
            shape(d, OPND_WIDE_ELEM, OPND_SEW, OPND_WIDE_ELEM);
            d.rounds = 1;
            d.vstart_zero = 1;
            d.fp_max_sew = 32;
          end

          // BF16 forms are reserved unless SEW is 16, and otherwise follow their FP16 forms
          OP_FWMACCBF16: begin
            shape(d, OPND_WIDE, OPND_SEW, src1);
            d.rounds = 1;
            d.fp_min_sew = 16;
            d.fp_max_sew = 16;
          end

          OP_FWCVTBF16_F_F: begin
            shape(d, OPND_WIDE, OPND_SEW, OPND_NONE);
            d.fp_min_sew = 16;
            d.fp_max_sew = 16;
          end

          OP_FNCVTBF16_F_F: begin
            shape(d, OPND_SEW, OPND_WIDE, OPND_NONE);
            d.rounds = 1;
            d.fp_min_sew = 16;
            d.fp_max_sew = 16;
          end

          default: ;
        endcase
      end

      // Masked-only forms carry v0 as an operand, not as a predicate
      if (d.masked_only && insn[25]) d.grp = GRP_ILLEGAL;
      if (d.unmasked_only && !insn[25]) d.grp = GRP_ILLEGAL;
    endfunction

    // Effective element width (log2 of bytes, -1 for a mask) and EMUL (log2) of one operand
    static function void operand_geometry(input opnd_e kind, input int sew, input int lmul,
                                          output int eew, output int emul);
      eew  = sew;
      emul = lmul;
      case (kind)
        OPND_WIDE: begin
          eew  = sew + 1;
          emul = lmul + 1;
        end
        OPND_EXT2: begin
          eew  = sew - 1;
          emul = lmul - 1;
        end
        OPND_EXT4: begin
          eew  = sew - 2;
          emul = lmul - 2;
        end
        OPND_EXT8: begin
          eew  = sew - 3;
          emul = lmul - 3;
        end
        OPND_MASK: begin
          eew  = -1;
          emul = 0;
        end
        OPND_ELEM: emul = 0;
        OPND_WIDE_ELEM: begin
          eew  = sew + 1;
          emul = 0;
        end
        OPND_EI16: begin
          eew  = 1;
          emul = lmul + 1 - sew;
        end
        default:   ;
      endcase
    endfunction

    // Registers spanned by a group of EMUL 2**emul
    static function int group_regs(input int emul);
      return (emul > 0) ? (1 << emul) : 1;
    endfunction

    // Check that a group is in range and aligned
    static function bit group_ok(input int base, input int emul);
      if (emul > 3 || emul < -3) return 0;
      return (base % group_regs(emul)) == 0;
    endfunction

    static function bit groups_overlap(input int base_a, input int regs_a, input int base_b,
                                       input int regs_b);
      return (base_a < base_b + regs_b) && (base_b < base_a + regs_a);
    endfunction

    // Source and destination overlap rule of mixed-width operands
    static function bit overlap_ok(input int dst_base, input int dst_eew, input int dst_emul,
                                   input int src_base, input int src_eew, input int src_emul);
      int dst_regs;
      int src_regs;
      dst_regs = group_regs(dst_emul);
      src_regs = group_regs(src_emul);
      if (!groups_overlap(dst_base, dst_regs, src_base, src_regs)) return 1;
      if (dst_eew == src_eew) return 1;

      // Let a narrower destination overlap only the lowest part of the source
      if (dst_eew < src_eew) return dst_base == src_base;

      // Let a wider destination overlap only in its highest part, from a source of EMUL 1 or more
      return (src_emul >= 0) && (src_base + src_regs == dst_base + dst_regs);
    endfunction

    // Legality of a CSR access
    static function bit csr_legal(input dec_t d);
      case (d.csr)
        CSR_FFLAGS, CSR_FRM, CSR_FCSR, CSR_VSTART, CSR_VXSAT, CSR_VXRM, CSR_VCSR, CSR_SPWERRINFO:
        return 1;
        CSR_VL, CSR_VTYPE, CSR_VLENB, CSR_SPWERRADDR: return !d.csr_write;
        default: return 0;
      endcase
    endfunction

    // Legality of a load or store under the current vtype
    static function bit mem_legal(input dec_t d, input logic [63:0] vtype);
      int sew;
      int lmul;
      int data_eew;
      int data_emul;
      int index_emul;
      int fields;
      int data_regs;
      bit is_load;
      is_load = (d.grp == GRP_LOAD);
      fields  = int'(d.nfields);

      // Whole-register accesses ignore vtype
      if (d.mode == MEM_WHOLE) return (int'(d.vd_reg) % fields) == 0;
      if (vtype[63]) return 0;

      sew  = sew_log2(vtype);
      lmul = lmul_log2(vtype);

      // Mask accesses use one register
      if (d.mode == MEM_MASK) return 1;

      // Take the data EEW from the encoding, or SEW for indexed accesses
      data_eew  = (d.mode == MEM_INDEXED) ? sew : int'(d.mem_eew_log2);
      data_emul = lmul + data_eew - sew;
      if (data_emul > 3 || data_emul < -3) return 0;
      data_regs = group_regs(data_emul);
      if (!group_ok(int'(d.vd_reg), data_emul)) return 0;
      if (fields * data_regs > 8) return 0;
      if (int'(d.vd_reg) + fields * data_regs > 32) return 0;

      // Masked loads never overwrite v0
      if (is_load && !d.vm && d.vd_reg == 5'd0) return 0;

      if (d.mode == MEM_INDEXED) begin
        index_emul = lmul + int'(d.mem_eew_log2) - sew;
        if (!group_ok(int'(d.vs2_reg), index_emul)) return 0;
        if (is_load) begin
          if (fields > 1) begin
            if (groups_overlap(
                    int'(d.vd_reg), fields * data_regs, int'(d.vs2_reg), group_regs(index_emul)
                ))
              return 0;
          end else if (!overlap_ok(
                  int'(d.vd_reg),
                  data_eew,
                  data_emul,
                  int'(d.vs2_reg),
                  int'(d.mem_eew_log2),
                  index_emul
              )) begin
            return 0;
          end
        end
      end
      return 1;
    endfunction

    // Legality of an OP-V arithmetic instruction under the current state
    static function bit arith_legal(input dec_t d, input logic [63:0] vtype, input int vstart,
                                    input logic [2:0] frm);
      int sew;
      int lmul;
      int sew_bits;
      int vd_eew;
      int vd_emul;
      int vs2_eew;
      int vs2_emul;
      int vs1_eew;
      int vs1_emul;
      int vd_base;
      int vs2_base;
      int vs1_base;
      bit vd_group;
      bit vs2_group;
      bit vs1_group;

      vd_base  = int'(d.vd_reg);
      vs2_base = int'(d.vs2_reg);
      vs1_base = int'(d.vs1_reg);

      // Whole-register moves ignore vtype
      if (d.op == OP_MV_NR) begin
        return (vd_base % int'(d.nreg) == 0) && (vs2_base % int'(d.nreg) == 0);
      end
      if (vtype[63]) return 0;

      sew = sew_log2(vtype);
      lmul = lmul_log2(vtype);
      sew_bits = 8 << sew;

      // Element width limits
      if (d.fp_max_sew != 0) begin
        if (sew_bits < int'(d.fp_min_sew) || sew_bits > int'(d.fp_max_sew)) return 0;
      end
      if (sew_bits < int'(d.min_sew) || sew_bits > int'(d.max_sew)) return 0;

      // Rounding mode and vstart requirements
      if (d.rounds && frm > 3'd4) return 0;
      if (d.vstart_zero && vstart != 0) return 0;

      // Group shapes and alignment
      operand_geometry(d.vd, sew, lmul, vd_eew, vd_emul);
      operand_geometry(d.vs2, sew, lmul, vs2_eew, vs2_emul);
      operand_geometry(d.vs1, sew, lmul, vs1_eew, vs1_emul);
      vd_group  = !(d.vd inside {OPND_NONE, OPND_ELEM, OPND_WIDE_ELEM, OPND_MASK});
      vs2_group = !(d.vs2 inside {OPND_NONE, OPND_ELEM, OPND_WIDE_ELEM, OPND_MASK});
      vs1_group = !(d.vs1 inside {OPND_NONE, OPND_ELEM, OPND_WIDE_ELEM, OPND_MASK});
      if (vd_group && !group_ok(vd_base, vd_emul)) return 0;
      if (vs2_group && !group_ok(vs2_base, vs2_emul)) return 0;
      if (vs1_group && !group_ok(vs1_base, vs1_emul)) return 0;

      // Reductions reach EMUL 1 at most in vd and vs1, but vs2 still follows LMUL
      if (d.vd inside {OPND_ELEM, OPND_WIDE_ELEM} && d.vs2 == OPND_SEW) begin
        return 1;
      end

      // Mixed-width overlap of vd with each source
      if (d.vd != OPND_NONE && d.vd != OPND_ELEM) begin
        if (d.vs2 != OPND_NONE && d.vs2 != OPND_ELEM) begin
          if (d.no_overlap_vs2) begin
            if (groups_overlap(vd_base, group_regs(vd_emul), vs2_base, group_regs(vs2_emul)))
              return 0;
          end else if (!overlap_ok(vd_base, vd_eew, vd_emul, vs2_base, vs2_eew, vs2_emul)) begin
            return 0;
          end
        end
        if (d.vs1 != OPND_NONE) begin
          if (d.no_overlap_vs1) begin
            if (groups_overlap(vd_base, group_regs(vd_emul), vs1_base, group_regs(vs1_emul)))
              return 0;
          end else if (!overlap_ok(vd_base, vd_eew, vd_emul, vs1_base, vs1_eew, vs1_emul)) begin
            return 0;
          end
        end
      end

      // v0 as the mask of a masked destination, and as the carry of vadc and vsbc
      if (!d.vm && vd_base == 0) begin
        if (d.vd != OPND_MASK && d.vd != OPND_NONE) return 0;
        if (d.no_overlap_v0) return 0;
      end
      return 1;
    endfunction

    // Full legality check of one instruction
    static function bit insn_legal(input logic [31:0] insn, input logic [63:0] vtype,
                                   input int unsigned vl, input int unsigned vstart,
                                   input logic [2:0] frm);
      dec_t d;
      d = decode(insn);
      case (d.grp)
        GRP_CSR: return csr_legal(d);
        GRP_CFG: return 1;
        GRP_LOAD, GRP_STORE: return mem_legal(d, vtype);
        GRP_ARITH: return arith_legal(d, vtype, int'(vstart), frm);
        default: return 0;
      endcase
    endfunction

    // vsetvli, vsetivli and vsetvl
    static function void vsetvl_compute(input logic [31:0] insn, input logic [63:0] rs1_value,
                                        input logic [63:0] rs2_value, input logic [63:0] old_vtype,
                                        input int unsigned old_vl, output logic [63:0] new_vtype,
                                        output int unsigned new_vl);
      logic [63:0] requested;
      logic [63:0] avl;
      logic [4:0] rd;
      logic [4:0] rs1;
      int vlmax;
      rd  = insn[11:7];
      rs1 = insn[19:15];

      // Requested vtype and AVL by form
      if (!insn[31]) begin
        requested = {53'd0, insn[30:20]};
      end else if (insn[30]) begin
        requested = {54'd0, insn[29:20]};
      end else begin
        requested = rs2_value;
      end
      if (insn[31:30] == 2'b11) avl = {59'd0, rs1};
      else if (rs1 != 5'd0) avl = rs1_value;
      else if (rd != 5'd0) avl = '1;
      else avl = 64'(old_vl);

      // Unsupported vtype sets vill and clears vl
      if (!vtype_supported(requested)) begin
        new_vtype = VTYPE_VILL;
        new_vl = 0;
        return;
      end
      new_vtype = requested;
      vlmax = vlmax_of(requested);
      new_vl = (avl > 64'(vlmax)) ? vlmax : int'(avl);
    endfunction

  endclass

endpackage

// Testbench instruction encoders

package spw_tb_pkg;

  import spw_pkg::*;

  // One instruction of a program with its scalar operands
  typedef struct {
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [63:0] frs1;
    string text;
  } tb_insn_t;

  typedef tb_insn_t tb_program_t[$];

  // One reported instruction, as the core saw it
  typedef struct {
    tb_insn_t entry;
    int index;
    spw_if_pkg::report_t report;
    longint unsigned cycle;
  } tb_retired_t;

  // Major opcodes and funct3 categories
  localparam logic [6:0] OpcodeV = 7'b1010111;
  localparam logic [6:0] OpcodeLoadFp = 7'b0000111;
  localparam logic [6:0] OpcodeStoreFp = 7'b0100111;
  localparam logic [6:0] OpcodeSystem = 7'b1110011;
  localparam logic [2:0] OpIvv = 3'b000;
  localparam logic [2:0] OpFvv = 3'b001;
  localparam logic [2:0] OpMvv = 3'b010;
  localparam logic [2:0] OpIvi = 3'b011;
  localparam logic [2:0] OpIvx = 3'b100;
  localparam logic [2:0] OpFvf = 3'b101;
  localparam logic [2:0] OpMvx = 3'b110;
  localparam logic [2:0] OpCfg = 3'b111;

  // Scalar registers named in the encodings
  localparam int unsigned XRd = 10;
  localparam int unsigned XRs1 = 11;
  localparam int unsigned XRs2 = 12;
  localparam int unsigned FRs1 = 10;

  // CSR numbers
  localparam logic [11:0] CsrFflags = 12'h001;
  localparam logic [11:0] CsrFrm = 12'h002;
  localparam logic [11:0] CsrFcsr = 12'h003;
  localparam logic [11:0] CsrVstart = 12'h008;
  localparam logic [11:0] CsrVxsat = 12'h009;
  localparam logic [11:0] CsrVxrm = 12'h00A;
  localparam logic [11:0] CsrVcsr = 12'h00F;
  localparam logic [11:0] CsrVl = 12'hC20;
  localparam logic [11:0] CsrVtype = 12'hC21;
  localparam logic [11:0] CsrVlenb = 12'hC22;
  localparam logic [11:0] CsrErrAddr = 12'h7C0;
  localparam logic [11:0] CsrErrInfo = 12'h7C1;

  // Operation table: funct6 and the funct3 group (I integer, M mask/multiply, F floating point)
  function automatic bit op_lookup(input string base, output logic [5:0] funct6, output byte group);
    /* verilator no_inline_task */
    group  = "I";
    funct6 = 6'h3f;
    case (base)
      "vadd": funct6 = 6'b000000;
      "vsub": funct6 = 6'b000010;
      "vrsub": funct6 = 6'b000011;
      "vminu": funct6 = 6'b000100;
      "vmin": funct6 = 6'b000101;
      "vmaxu": funct6 = 6'b000110;
      "vmax": funct6 = 6'b000111;
      "vand": funct6 = 6'b001001;
      "vor": funct6 = 6'b001010;
      "vxor": funct6 = 6'b001011;
      "vrgather": funct6 = 6'b001100;
      "vslideup": funct6 = 6'b001110;
      "vrgatherei16": funct6 = 6'b001110;
      "vslidedown": funct6 = 6'b001111;
      "vadc": funct6 = 6'b010000;
      "vmadc": funct6 = 6'b010001;
      "vsbc": funct6 = 6'b010010;
      "vmsbc": funct6 = 6'b010011;
      "vmerge", "vmv": funct6 = 6'b010111;
      "vmseq": funct6 = 6'b011000;
      "vmsne": funct6 = 6'b011001;
      "vmsltu": funct6 = 6'b011010;
      "vmslt": funct6 = 6'b011011;
      "vmsleu": funct6 = 6'b011100;
      "vmsle": funct6 = 6'b011101;
      "vmsgtu": funct6 = 6'b011110;
      "vmsgt": funct6 = 6'b011111;
      "vsaddu": funct6 = 6'b100000;
      "vsadd": funct6 = 6'b100001;
      "vssubu": funct6 = 6'b100010;
      "vssub": funct6 = 6'b100011;
      "vsll": funct6 = 6'b100101;
      "vsmul": funct6 = 6'b100111;
      "vsrl": funct6 = 6'b101000;
      "vsra": funct6 = 6'b101001;
      "vssrl": funct6 = 6'b101010;
      "vssra": funct6 = 6'b101011;
      "vnsrl": funct6 = 6'b101100;
      "vnsra": funct6 = 6'b101101;
      "vnclipu": funct6 = 6'b101110;
      "vnclip": funct6 = 6'b101111;
      "vwredsumu": funct6 = 6'b110000;
      "vwredsum": funct6 = 6'b110001;
      default: group = "M";
    endcase
    if (group == "I") return 1'b1;
    case (base)
      "vredsum": funct6 = 6'b000000;
      "vredand": funct6 = 6'b000001;
      "vredor": funct6 = 6'b000010;
      "vredxor": funct6 = 6'b000011;
      "vredminu": funct6 = 6'b000100;
      "vredmin": funct6 = 6'b000101;
      "vredmaxu": funct6 = 6'b000110;
      "vredmax": funct6 = 6'b000111;
      "vaaddu": funct6 = 6'b001000;
      "vaadd": funct6 = 6'b001001;
      "vasubu": funct6 = 6'b001010;
      "vasub": funct6 = 6'b001011;
      "vslide1up": funct6 = 6'b001110;
      "vslide1down": funct6 = 6'b001111;
      "vcompress": funct6 = 6'b010111;
      "vmandn": funct6 = 6'b011000;
      "vmand": funct6 = 6'b011001;
      "vmor": funct6 = 6'b011010;
      "vmxor": funct6 = 6'b011011;
      "vmorn": funct6 = 6'b011100;
      "vmnand": funct6 = 6'b011101;
      "vmnor": funct6 = 6'b011110;
      "vmxnor": funct6 = 6'b011111;
      "vdivu": funct6 = 6'b100000;
      "vdiv": funct6 = 6'b100001;
      "vremu": funct6 = 6'b100010;
      "vrem": funct6 = 6'b100011;
      "vmulhu": funct6 = 6'b100100;
      "vmul": funct6 = 6'b100101;
      "vmulhsu": funct6 = 6'b100110;
      "vmulh": funct6 = 6'b100111;
      "vmadd": funct6 = 6'b101001;
      "vnmsub": funct6 = 6'b101011;
      "vmacc": funct6 = 6'b101101;
      "vnmsac": funct6 = 6'b101111;
      "vwaddu": funct6 = 6'b110000;
      "vwadd": funct6 = 6'b110001;
      "vwsubu": funct6 = 6'b110010;
      "vwsub": funct6 = 6'b110011;
      "vwaddu.w": funct6 = 6'b110100;
      "vwadd.w": funct6 = 6'b110101;
      "vwsubu.w": funct6 = 6'b110110;
      "vwsub.w": funct6 = 6'b110111;
      "vwmulu": funct6 = 6'b111000;
      "vwmulsu": funct6 = 6'b111010;
      "vwmul": funct6 = 6'b111011;
      "vwmaccu": funct6 = 6'b111100;
      "vwmacc": funct6 = 6'b111101;
      "vwmaccus": funct6 = 6'b111110;
      "vwmaccsu": funct6 = 6'b111111;
      default: group = "F";
    endcase
    if (group == "M") return 1'b1;
    case (base)
      "vfadd": funct6 = 6'b000000;
      "vfredusum": funct6 = 6'b000001;
      "vfsub": funct6 = 6'b000010;
      "vfredosum": funct6 = 6'b000011;
      "vfmin": funct6 = 6'b000100;
      "vfredmin": funct6 = 6'b000101;
      "vfmax": funct6 = 6'b000110;
      "vfredmax": funct6 = 6'b000111;
      "vfsgnj": funct6 = 6'b001000;
      "vfsgnjn": funct6 = 6'b001001;
      "vfsgnjx": funct6 = 6'b001010;
      "vfslide1up": funct6 = 6'b001110;
      "vfslide1down": funct6 = 6'b001111;
      "vfmerge", "vfmv": funct6 = 6'b010111;
      "vmfeq": funct6 = 6'b011000;
      "vmfle": funct6 = 6'b011001;
      "vmflt": funct6 = 6'b011011;
      "vmfne": funct6 = 6'b011100;
      "vmfgt": funct6 = 6'b011101;
      "vmfge": funct6 = 6'b011111;
      "vfdiv": funct6 = 6'b100000;
      "vfrdiv": funct6 = 6'b100001;
      "vfmul": funct6 = 6'b100100;
      "vfrsub": funct6 = 6'b100111;
      "vfmadd": funct6 = 6'b101000;
      "vfnmadd": funct6 = 6'b101001;
      "vfmsub": funct6 = 6'b101010;
      "vfnmsub": funct6 = 6'b101011;
      "vfmacc": funct6 = 6'b101100;
      "vfnmacc": funct6 = 6'b101101;
      "vfmsac": funct6 = 6'b101110;
      "vfnmsac": funct6 = 6'b101111;
      "vfwadd": funct6 = 6'b110000;
      "vfwredusum": funct6 = 6'b110001;
      "vfwsub": funct6 = 6'b110010;
      "vfwredosum": funct6 = 6'b110011;
      "vfwadd.w": funct6 = 6'b110100;
      "vfwsub.w": funct6 = 6'b110110;
      "vfwmul": funct6 = 6'b111000;
      "vfwmacc": funct6 = 6'b111100;
      "vfwnmacc": funct6 = 6'b111101;
      "vfwmsac": funct6 = 6'b111110;
      "vfwnmsac": funct6 = 6'b111111;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Raw OP-V word
  function automatic logic [31:0] enc_opv(logic [5:0] funct6, logic vm, int unsigned vs2,
                                          int unsigned field1, logic [2:0] funct3, int unsigned vd);
    /* verilator no_inline_task */
    return {funct6, vm, 5'(vs2), 5'(field1), funct3, 5'(vd), OpcodeV};
  endfunction

  function automatic tb_insn_t make(logic [31:0] insn, logic [63:0] rs1, logic [63:0] rs2,
                                    logic [63:0] frs1, string text);
    /* verilator no_inline_task */
    tb_insn_t entry;
    entry.insn = insn;
    entry.rs1  = rs1;
    entry.rs2  = rs2;
    entry.frs1 = frs1;
    entry.text = text;
    return entry;
  endfunction

  // Arithmetic form such as "vadd.vv", "vwaddu.wx", "vadc.vim", "vfmacc.vf" or "vmand.mm".
  // vd, vs2, then src1 as vs1, simm5 or the scalar value of rs1/frs1 by the suffix.
  function automatic tb_insn_t v_op(string mnemonic, int unsigned vd, int unsigned vs2,
                                    longint src1, bit masked = 1'b0);
    /* verilator no_inline_task */
    string base;
    string suffix;
    int dot;
    logic [5:0] funct6;
    byte group;
    logic [2:0] funct3;
    logic vm;
    int unsigned field1;
    logic [63:0] rs1;
    logic [63:0] frs1;
    dot = -1;
    for (int i = 0; i < mnemonic.len(); i++) begin
      if (mnemonic[i] == ".") begin
        dot = i;
        break;
      end
    end
    base   = mnemonic.substr(0, dot - 1);
    suffix = mnemonic.substr(dot + 1, mnemonic.len() - 1);
    if (suffix[0] == "w" && (base == "vwaddu" || base == "vwadd" || base == "vwsubu"
                             || base == "vwsub" || base == "vfwadd" || base == "vfwsub")) begin
      base = {base, ".w"};
    end
    if (!op_lookup(base, funct6, group)) begin
      $fatal(1, "v_op: unknown mnemonic %s", mnemonic);
    end
    rs1 = 64'h0;
    frs1 = 64'h0;
    field1 = 0;
    vm = !masked;
    case (suffix[suffix.len()-1])
      "x": begin
        funct3 = (group == "I") ? OpIvx : OpMvx;
        field1 = XRs1;
        rs1 = src1;
      end
      "i": begin
        funct3 = OpIvi;
        field1 = src1 & 32'h1f;
      end
      "f": begin
        funct3 = OpFvf;
        field1 = FRs1;
        frs1   = src1;
      end
      "m": begin
        if (suffix == "mm") begin
          funct3 = OpMvv;
          field1 = src1;
          vm = 1'b1;
        end else begin
          vm = 1'b0;
          case (suffix[suffix.len()-2])
            "x": begin
              funct3 = OpIvx;
              field1 = XRs1;
              rs1 = src1;
            end
            "i": begin
              funct3 = OpIvi;
              field1 = src1 & 32'h1f;
            end
            "f": begin
              funct3 = OpFvf;
              field1 = FRs1;
              frs1   = src1;
            end
            default: begin
              funct3 = OpIvv;
              field1 = src1;
            end
          endcase
        end
      end
      default: begin
        funct3 = (group == "I") ? OpIvv : (group == "M") ? OpMvv : OpFvv;
        field1 = src1;
      end
    endcase
    return make(
        enc_opv(
            funct6, vm, vs2, field1, funct3, vd
        ),
        rs1,
        64'h0,
        frs1,
        $sformatf(
            "%s v%0d, v%0d, %0h%s", mnemonic, vd, vs2, src1, masked ? ", v0.t" : "")
    );
  endfunction

  // Moves vmv.v.v, vmv.v.x, vmv.v.i and vfmv.v.f
  function automatic tb_insn_t v_mv(string mnemonic, int unsigned vd, longint src1);
    /* verilator no_inline_task */
    case (mnemonic)
      "vmv.v.v":
      return make(
          enc_opv(
              6'b010111, 1'b1, 0, src1, OpIvv, vd
          ),
          0,
          0,
          0,
          $sformatf(
              "vmv.v.v v%0d, v%0d", vd, src1)
      );
      "vmv.v.x":
      return make(
          enc_opv(
              6'b010111, 1'b1, 0, XRs1, OpIvx, vd
          ),
          src1,
          0,
          0,
          $sformatf(
              "vmv.v.x v%0d, %0h", vd, src1)
      );
      "vmv.v.i":
      return make(
          enc_opv(
              6'b010111, 1'b1, 0, src1 & 32'h1f, OpIvi, vd
          ),
          0,
          0,
          0,
          $sformatf(
              "vmv.v.i v%0d, %0d", vd, src1)
      );
      default:
      return make(
          enc_opv(
              6'b010111, 1'b1, 0, FRs1, OpFvf, vd
          ),
          0,
          0,
          src1,
          $sformatf(
              "vfmv.v.f v%0d, %0h", vd, src1)
      );
    endcase
  endfunction

  // Scalar moves
  function automatic tb_insn_t vmv_x_s(int unsigned vs2);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, 1'b1, vs2, 0, OpMvv, XRd
        ),
        0,
        0,
        0,
        $sformatf(
            "vmv.x.s x%0d, v%0d", XRd, vs2)
    );
  endfunction

  function automatic tb_insn_t vmv_s_x(int unsigned vd, logic [63:0] value);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, 1'b1, 0, XRs1, OpMvx, vd
        ),
        value,
        0,
        0,
        $sformatf(
            "vmv.s.x v%0d, %0h", vd, value)
    );
  endfunction

  function automatic tb_insn_t vfmv_f_s(int unsigned vs2);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, 1'b1, vs2, 0, OpFvv, XRd
        ),
        0,
        0,
        0,
        $sformatf(
            "vfmv.f.s f%0d, v%0d", XRd, vs2)
    );
  endfunction

  function automatic tb_insn_t vfmv_s_f(int unsigned vd, logic [63:0] value);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, 1'b1, 0, FRs1, OpFvf, vd
        ),
        0,
        0,
        value,
        $sformatf(
            "vfmv.s.f v%0d, %0h", vd, value)
    );
  endfunction

  // Whole-register move of 1, 2, 4 or 8 registers
  function automatic tb_insn_t vmv_nr(int unsigned nr, int unsigned vd, int unsigned vs2);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b100111, 1'b1, vs2, nr - 1, OpIvi, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "vmv%0dr.v v%0d, v%0d", nr, vd, vs2)
    );
  endfunction

  // Unary groups
  function automatic tb_insn_t vid(int unsigned vd, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010100, !masked, 0, 5'b10001, OpMvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "vid.v v%0d%s", vd, masked ? ", v0.t" : "")
    );
  endfunction

  // Extension: kind "vzext.vf2", "vsext.vf4" and so on
  function automatic tb_insn_t vext(string kind, int unsigned vd, int unsigned vs2,
                                    bit masked = 1'b0);
    logic [4:0] code;
    case (kind)
      "vzext.vf8": code = 5'b00010;
      "vsext.vf8": code = 5'b00011;
      "vzext.vf4": code = 5'b00100;
      "vsext.vf4": code = 5'b00101;
      "vzext.vf2": code = 5'b00110;
      default: code = 5'b00111;
    endcase
    return make(
        enc_opv(
            6'b010010, !masked, vs2, code, OpMvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "%s v%0d, v%0d%s", kind, vd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vfclass(int unsigned vd, int unsigned vs2, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010011, !masked, vs2, 5'b10000, OpFvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "vfclass.v v%0d, v%0d%s", vd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vcpop(int unsigned vs2, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, !masked, vs2, 5'b10000, OpMvv, XRd
        ),
        0,
        0,
        0,
        $sformatf(
            "vcpop.m x%0d, v%0d%s", XRd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vfirst(int unsigned vs2, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010000, !masked, vs2, 5'b10001, OpMvv, XRd
        ),
        0,
        0,
        0,
        $sformatf(
            "vfirst.m x%0d, v%0d%s", XRd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  // FP unary groups: conversions, square root and the estimates
  function automatic tb_insn_t vfunary(string kind, int unsigned vd, int unsigned vs2,
                                       bit masked = 1'b0);
    /* verilator no_inline_task */
    logic [5:0] funct6;
    logic [4:0] code;
    funct6 = 6'b010010;
    case (kind)
      "vfcvt.xu.f.v": code = 5'b00000;
      "vfcvt.x.f.v": code = 5'b00001;
      "vfcvt.f.xu.v": code = 5'b00010;
      "vfcvt.f.x.v": code = 5'b00011;
      "vfcvt.rtz.xu.f.v": code = 5'b00110;
      "vfcvt.rtz.x.f.v": code = 5'b00111;
      "vfwcvt.xu.f.v": code = 5'b01000;
      "vfwcvt.x.f.v": code = 5'b01001;
      "vfwcvt.f.xu.v": code = 5'b01010;
      "vfwcvt.f.x.v": code = 5'b01011;
      "vfwcvt.f.f.v": code = 5'b01100;
      "vfwcvt.rtz.xu.f.v": code = 5'b01110;
      "vfwcvt.rtz.x.f.v": code = 5'b01111;
      "vfncvt.xu.f.w": code = 5'b10000;
      "vfncvt.x.f.w": code = 5'b10001;
      "vfncvt.f.xu.w": code = 5'b10010;
      "vfncvt.f.x.w": code = 5'b10011;
      "vfncvt.f.f.w": code = 5'b10100;
      "vfncvt.rod.f.f.w": code = 5'b10101;
      "vfncvt.rtz.xu.f.w": code = 5'b10110;
      "vfncvt.rtz.x.f.w": code = 5'b10111;
      "vfsqrt.v": begin
        funct6 = 6'b010011;
        code = 5'b00000;
      end
      "vfrsqrt7.v": begin
        funct6 = 6'b010011;
        code = 5'b00100;
      end
      "vfrec7.v": begin
        funct6 = 6'b010011;
        code = 5'b00101;
      end
      default: $fatal(1, "vfunary: unknown kind %s", kind);
    endcase
    return make(
        enc_opv(
            funct6, !masked, vs2, code, OpFvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "%s v%0d, v%0d%s", kind, vd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  // Mask unary group: vmsbf, vmsof, vmsif and viota
  function automatic tb_insn_t vmunary(string kind, int unsigned vd, int unsigned vs2,
                                       bit masked = 1'b0);
    /* verilator no_inline_task */
    logic [4:0] code;
    case (kind)
      "vmsbf.m": code = 5'b00001;
      "vmsof.m": code = 5'b00010;
      "vmsif.m": code = 5'b00011;
      default: code = 5'b10000;
    endcase
    return make(
        enc_opv(
            6'b010100, !masked, vs2, code, OpMvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "%s v%0d, v%0d%s", kind, vd, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vcompress(int unsigned vd, int unsigned vs2, int unsigned vs1);
    /* verilator no_inline_task */
    return make(
        enc_opv(
            6'b010111, 1'b1, vs2, vs1, OpMvv, vd
        ),
        0,
        0,
        0,
        $sformatf(
            "vcompress.vm v%0d, v%0d, v%0d", vd, vs2, vs1)
    );
  endfunction

  // vtype immediate
  function automatic logic [10:0] vtypei(int unsigned sew, int lmul_log2, bit ta = 1'b0,
                                         bit ma = 1'b0);
    logic [2:0] vsew;
    logic [2:0] vlmul;
    case (sew)
      8: vsew = 3'd0;
      16: vsew = 3'd1;
      32: vsew = 3'd2;
      default: vsew = 3'd3;
    endcase
    vlmul = 3'(lmul_log2);
    return {3'b000, ma, ta, vsew, vlmul};
  endfunction

  function automatic tb_insn_t vsetvli(logic [63:0] avl, logic [10:0] vtype, int unsigned rd = XRd,
                                       int unsigned rs1 = XRs1);
    /* verilator no_inline_task */
    return make(
        {
          1'b0, vtype, 5'(rs1), OpCfg, 5'(rd), OpcodeV
        },
        avl,
        0,
        0,
        $sformatf(
            "vsetvli x%0d, x%0d(%0d), %03h", rd, rs1, avl, vtype)
    );
  endfunction

  function automatic tb_insn_t vsetivli(int unsigned uimm, logic [9:0] vtype,
                                        int unsigned rd = XRd);
    /* verilator no_inline_task */
    return make(
        {
          2'b11, vtype, 5'(uimm), OpCfg, 5'(rd), OpcodeV
        },
        0,
        0,
        0,
        $sformatf(
            "vsetivli x%0d, %0d, %03h", rd, uimm, vtype)
    );
  endfunction

  function automatic tb_insn_t vsetvl(logic [63:0] avl, logic [63:0] vtype, int unsigned rd = XRd,
                                      int unsigned rs1 = XRs1);
    /* verilator no_inline_task */
    return make(
        {
          7'b1000000, 5'(XRs2), 5'(rs1), OpCfg, 5'(rd), OpcodeV
        },
        avl,
        vtype,
        0,
        $sformatf(
            "vsetvl x%0d, x%0d(%0d), %h", rd, rs1, avl, vtype)
    );
  endfunction

  // Memory width field of an element width
  function automatic logic [2:0] mem_width(int unsigned eew);
    case (eew)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  function automatic logic [31:0] enc_mem(bit store, int unsigned nf, logic [1:0] mop, logic vm,
                                          logic [4:0] field2, int unsigned eew, int unsigned vd);
    /* verilator no_inline_task */
    return {
      3'(nf - 1),
      1'b0,
      mop,
      vm,
      field2,
      5'(XRs1),
      mem_width(eew),
      5'(vd),
      store ? OpcodeStoreFp : OpcodeLoadFp
    };
  endfunction

  // Unit-stride, fault-only-first and segment accesses
  function automatic tb_insn_t vle(int unsigned eew, int unsigned vd, logic [63:0] base,
                                   bit masked = 1'b0, int unsigned nf = 1);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, nf, 2'b00, !masked, 5'b00000, eew, vd
        ),
        base,
        0,
        0,
        $sformatf(
            "vl%se%0d.v v%0d, (%h)%s",
            nf > 1 ? $sformatf(
                "seg%0d", nf
            ) : "",
            eew,
            vd,
            base,
            masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vse(int unsigned eew, int unsigned vs3, logic [63:0] base,
                                   bit masked = 1'b0, int unsigned nf = 1);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b1, nf, 2'b00, !masked, 5'b00000, eew, vs3
        ),
        base,
        0,
        0,
        $sformatf(
            "vs%se%0d.v v%0d, (%h)%s",
            nf > 1 ? $sformatf(
                "seg%0d", nf
            ) : "",
            eew,
            vs3,
            base,
            masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vleff(int unsigned eew, int unsigned vd, logic [63:0] base,
                                     bit masked = 1'b0, int unsigned nf = 1);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, nf, 2'b00, !masked, 5'b10000, eew, vd
        ),
        base,
        0,
        0,
        $sformatf(
            "vl%se%0dff.v v%0d, (%h)%s",
            nf > 1 ? $sformatf(
                "seg%0d", nf
            ) : "",
            eew,
            vd,
            base,
            masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vlse(int unsigned eew, int unsigned vd, logic [63:0] base,
                                    logic [63:0] stride, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, 1, 2'b10, !masked, 5'(XRs2), eew, vd
        ),
        base,
        stride,
        0,
        $sformatf(
            "vlse%0d.v v%0d, (%h), %0d%s", eew, vd, base, stride, masked ? ", v0.t" : "")
    );
  endfunction

  function automatic tb_insn_t vluxei(int unsigned eew, int unsigned vd, logic [63:0] base,
                                      int unsigned vs2, bit masked = 1'b0);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, 1, 2'b01, !masked, 5'(vs2), eew, vd
        ),
        base,
        0,
        0,
        $sformatf(
            "vluxei%0d.v v%0d, (%h), v%0d%s", eew, vd, base, vs2, masked ? ", v0.t" : "")
    );
  endfunction

  // Strided access, also segmented
  function automatic tb_insn_t vstrided(bit store, int unsigned eew, int unsigned vreg,
                                        logic [63:0] base, logic [63:0] stride,
                                        bit masked = 1'b0, int unsigned nf = 1);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            store, nf, 2'b10, !masked, 5'(XRs2), eew, vreg
        ),
        base,
        stride,
        0,
        $sformatf(
            "v%ss%se%0d.v v%0d, (%h), %0d%s",
            store ? "s" : "l",
            nf > 1 ? $sformatf(
                "seg%0d", nf
            ) : "",
            eew,
            vreg,
            base,
            $signed(stride),
            masked ? ", v0.t" : "")
    );
  endfunction

  // Indexed access, unordered or ordered, also segmented
  function automatic tb_insn_t vindexed(bit store, bit ordered, int unsigned eew, int unsigned vreg,
                                        logic [63:0] base, int unsigned vs2, bit masked = 1'b0,
                                        int unsigned nf = 1);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            store, nf, ordered ? 2'b11 : 2'b01, !masked, 5'(vs2), eew, vreg
        ),
        base,
        0,
        0,
        $sformatf(
            "v%s%sx%sei%0d.v v%0d, (%h), v%0d%s",
            store ? "s" : "l",
            ordered ? "o" : "u",
            nf > 1 ? $sformatf(
                "seg%0d", nf
            ) : "",
            eew,
            vreg,
            base,
            vs2,
            masked ? ", v0.t" : "")
    );
  endfunction

  // Whole-register and mask accesses
  function automatic tb_insn_t vlre(int unsigned nf, int unsigned eew, int unsigned vd,
                                    logic [63:0] base);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, nf, 2'b00, 1'b1, 5'b01000, eew, vd
        ),
        base,
        0,
        0,
        $sformatf(
            "vl%0dre%0d.v v%0d, (%h)", nf, eew, vd, base)
    );
  endfunction

  function automatic tb_insn_t vsr(int unsigned nf, int unsigned vs3, logic [63:0] base);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b1, nf, 2'b00, 1'b1, 5'b01000, 8, vs3
        ),
        base,
        0,
        0,
        $sformatf(
            "vs%0dr.v v%0d, (%h)", nf, vs3, base)
    );
  endfunction

  function automatic tb_insn_t vlm(int unsigned vd, logic [63:0] base);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b0, 1, 2'b00, 1'b1, 5'b01011, 8, vd
        ),
        base,
        0,
        0,
        $sformatf(
            "vlm.v v%0d, (%h)", vd, base)
    );
  endfunction

  function automatic tb_insn_t vsm(int unsigned vs3, logic [63:0] base);
    /* verilator no_inline_task */
    return make(
        enc_mem(
            1'b1, 1, 2'b00, 1'b1, 5'b01011, 8, vs3
        ),
        base,
        0,
        0,
        $sformatf(
            "vsm.v v%0d, (%h)", vs3, base)
    );
  endfunction

  // CSR instructions: kind "csrrw", "csrrs", "csrrc" take a register value, the i forms an immediate
  function automatic tb_insn_t csr_op(string kind, logic [11:0] csr, logic [63:0] value,
                                      int unsigned rd = XRd, int unsigned rs1 = XRs1);
    /* verilator no_inline_task */
    logic [2:0] funct3;
    bit immediate;
    immediate = 1'b0;
    case (kind)
      "csrrw": funct3 = 3'b001;
      "csrrs": funct3 = 3'b010;
      "csrrc": funct3 = 3'b011;
      "csrrwi": begin
        funct3 = 3'b101;
        immediate = 1'b1;
      end
      "csrrsi": begin
        funct3 = 3'b110;
        immediate = 1'b1;
      end
      default: begin
        funct3 = 3'b111;
        immediate = 1'b1;
      end
    endcase
    if (immediate) begin
      return make(
          {
            csr, 5'(value), funct3, 5'(rd), OpcodeSystem
          },
          0,
          0,
          0,
          $sformatf(
              "%s x%0d, %03h, %0d", kind, rd, csr, value)
      );
    end
    return make(
        {
          csr, 5'(rs1), funct3, 5'(rd), OpcodeSystem
        },
        value,
        0,
        0,
        $sformatf(
            "%s x%0d, %03h, x%0d(%h)", kind, rd, csr, rs1, value)
    );
  endfunction

  function automatic tb_insn_t csr_read(logic [11:0] csr);
    /* verilator no_inline_task */
    return csr_op("csrrs", csr, 0, XRd, 0);
  endfunction

  function automatic tb_insn_t csr_write(logic [11:0] csr, logic [63:0] value);
    /* verilator no_inline_task */
    return csr_op("csrrw", csr, value, 0, XRs1);
  endfunction

  // Raw word, for reserved encodings
  function automatic tb_insn_t raw(logic [31:0] insn, logic [63:0] rs1 = 0, logic [63:0] rs2 = 0,
                                   logic [63:0] frs1 = 0);
    /* verilator no_inline_task */
    return make(insn, rs1, rs2, frs1, $sformatf(".word %08h", insn));
  endfunction

  // NaN-boxing of narrow FP scalars
  function automatic logic [63:0] box16(logic [15:0] value);
    /* verilator no_inline_task */
    return {48'hffff_ffff_ffff, value};
  endfunction

  function automatic logic [63:0] box32(logic [31:0] value);
    /* verilator no_inline_task */
    return {32'hffff_ffff, value};
  endfunction

  // Sparse byte memory with AXI error ranges on 32-byte blocks
  class tb_mem_store;

    typedef struct {
      longint unsigned base;
      longint unsigned limit;
      logic [1:0] resp;
    } err_range_t;

    byte unsigned bytes[longint unsigned];
    err_range_t err_ranges[$];

    // Unwritten bytes read as a fixed function of the address
    function byte unsigned fill_byte(longint unsigned addr);
      longint unsigned mix;
      mix = addr * 64'h9e37_79b9_7f4a_7c15;
      return mix[63:56] ^ addr[7:0];
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      if (bytes.exists(addr)) return bytes[addr];
      return fill_byte(addr);
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      bytes[addr] = value;
    endfunction

    function void clear();
      bytes.delete();
    endfunction

    function void copy_from(tb_mem_store other);
      bytes = other.bytes;
    endfunction

    function void add_error_range(longint unsigned base, longint unsigned limit, logic [1:0] resp);
      err_range_t range;
      range.base  = base;
      range.limit = limit;
      range.resp  = (resp == 2'b11) ? 2'b11 : 2'b10;
      err_ranges.push_back(range);
    endfunction

    function void clear_error_ranges();
      err_ranges.delete();
    endfunction

    // Response of the 32-byte block holding addr, OKAY when no error range touches it
    function logic [1:0] block_resp(longint unsigned addr);
      longint unsigned block;
      block = addr & ~64'd31;
      foreach (err_ranges[i]) begin
        if (err_ranges[i].base <= block + 31 && block <= err_ranges[i].limit) begin
          return err_ranges[i].resp;
        end
      end
      return 2'b00;
    endfunction

    function bit byte_error(longint unsigned addr);
      return block_resp(addr) != 2'b00;
    endfunction

    // Store one 32-byte beat under its strobes
    function void write_beat(longint unsigned block, logic [255:0] data, logic [31:0] strb);
      for (int i = 0; i < 32; i++) begin
        if (strb[i]) bytes[block+i] = data[i*8+:8];
      end
    endfunction

    function logic [255:0] read_beat(longint unsigned block);
      logic [255:0] data;
      for (int i = 0; i < 32; i++) data[i*8+:8] = read_byte(block + i);
      return data;
    endfunction

    // Count the bytes that differ from another memory, listing the first few
    function int unsigned diff(tb_mem_store other, ref string lines[$], input int unsigned limit);
      bit seen[longint unsigned];
      int unsigned bad;
      bad = 0;
      foreach (bytes[a]) seen[a] = 1'b1;
      foreach (other.bytes[a]) seen[a] = 1'b1;
      foreach (seen[a]) begin
        byte unsigned mine;
        byte unsigned theirs;
        mine   = read_byte(a);
        theirs = other.read_byte(a);
        if (mine != theirs) begin
          bad++;
          if (bad <= limit)
            lines.push_back($sformatf("memory %h: %02h, expected %02h", a, mine, theirs));
        end
      end
      return bad;
    endfunction

  endclass

  // Page mapping and programmable faults of the translation model
  class tb_page_map;

    typedef struct {
      int unsigned kind;
      bit stores_only;
    } fault_t;

    longint unsigned pattern = 64'h0000_0a5c_3000;
    int unsigned ppn_width = 44;
    fault_t faults[longint unsigned];

    function void set_fault(longint unsigned vpn, int unsigned kind, bit stores_only = 1'b0);
      fault_t fault;
      fault.kind = kind;
      fault.stores_only = stores_only;
      if (kind == 0) faults.delete(vpn);
      else faults[vpn] = fault;
    endfunction

    function void clear_faults();
      faults.delete();
    endfunction

    function longint unsigned map_ppn(longint unsigned vpn);
      return (vpn ^ pattern) & ((64'd1 << ppn_width) - 1);
    endfunction

    function int unsigned fault_of(longint unsigned vpn, bit is_store);
      if (!faults.exists(vpn)) return 0;
      if (faults[vpn].stores_only && !is_store) return 0;
      return faults[vpn].kind;
    endfunction

    // 0 ok, 1 page fault, 2 access fault, on 4 KiB pages
    function int translate(longint unsigned vaddr, bit is_store, output longint unsigned paddr);
      longint unsigned vpn;
      vpn   = vaddr >> 12;
      paddr = (map_ppn(vpn) << 12) | (vaddr & 64'hfff);
      return int'(fault_of(vpn, is_store));
    endfunction

  endclass

  // Random instruction streams of the classes the block executes
  class tb_stream_gen;

    longint unsigned rng_state;
    int unsigned cur_sew = 32;
    int cur_lmul = 0;

    // Shape bounds of drawn configuration changes, narrowed only by the tests of one corner shape
    int unsigned held_sew = 0;
    int lmul_floor = -3;
    int lmul_ceiling = 3;

    longint unsigned data_base;
    longint unsigned data_pages;

    function new(longint unsigned seed, longint unsigned base, longint unsigned pages);
      rng_state  = 64'h1234_5678_9abc_def1 ^ (seed * 64'h9e37_79b9_7f4a_7c15);
      data_base  = base;
      data_pages = pages;
    endfunction

    function int unsigned rnd(int unsigned range);
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return (range == 0) ? 0 : rng_state[47:16] % range;
    endfunction

    function bit coin(int unsigned pct);
      return rnd(100) < pct;
    endfunction

    function longint unsigned rnd64();
      return {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    endfunction

    function int unsigned vlmax_of(int unsigned sew, int lmul_log2);
      return (lmul_log2 >= 0) ? (VLEN / sew) << lmul_log2 : (VLEN / sew) >> (-lmul_log2);
    endfunction

    // Set vtype and vl, remembering the shape for the generators
    function tb_insn_t set_vtype(int unsigned avl, int unsigned sew, int lmul_log2, bit ta = 1'b0,
                                 bit ma = 1'b0);
      cur_sew  = sew;
      cur_lmul = lmul_log2;
      return vsetvli(avl, vtypei(sew, lmul_log2, ta, ma));
    endfunction

    // FP values that matter, per format
    function logic [63:0] fp_special(int unsigned sew);
      logic [63:0] value;
      case (sew)
        16: begin
          case (rnd(
              14
          ))
            0: value = 16'h0000;
            1: value = 16'h8000;
            2: value = 16'h7c00;
            3: value = 16'hfc00;
            4: value = 16'h7e00;
            5: value = 16'h7d00;
            6: value = 16'h0001;
            7: value = 16'h03ff;
            8: value = 16'h0400;
            9: value = 16'h7bff;
            10: value = 16'h3c00;
            11: value = {1'(rnd(2)), 5'h00, 10'(rnd(1024))};
            default: value = 16'(rnd(65536));
          endcase
        end
        32: begin
          case (rnd(
              14
          ))
            0: value = 32'h0000_0000;
            1: value = 32'h8000_0000;
            2: value = 32'h7f80_0000;
            3: value = 32'hff80_0000;
            4: value = 32'h7fc0_0000;
            5: value = 32'h7fa0_0000;
            6: value = 32'h0000_0001;
            7: value = 32'h007f_ffff;
            8: value = 32'h0080_0000;
            9: value = 32'h7f7f_ffff;
            10: value = 32'h3f80_0000;
            11: value = {1'(rnd(2)), 8'h00, 23'(rnd(32'h7f_ffff))};
            default: value = rnd(32'hffff_ffff);
          endcase
        end
        default: begin
          case (rnd(
              14
          ))
            0: value = 64'h0;
            1: value = 64'h8000_0000_0000_0000;
            2: value = 64'h7ff0_0000_0000_0000;
            3: value = 64'hfff0_0000_0000_0000;
            4: value = 64'h7ff8_0000_0000_0000;
            5: value = 64'h7ff4_0000_0000_0000;
            6: value = 64'h1;
            7: value = 64'h000f_ffff_ffff_ffff;
            8: value = 64'h0010_0000_0000_0000;
            9: value = 64'h7fef_ffff_ffff_ffff;
            10: value = 64'h3ff0_0000_0000_0000;
            11: value = {1'(rnd(2)), 11'h000, 52'(rnd64())};
            default: value = rnd64();
          endcase
        end
      endcase
      return value;
    endfunction

    // A .vf scalar, usually NaN-boxed
    function logic [63:0] fp_scalar(int unsigned sew);
      logic [63:0] value;
      value = fp_special(sew);
      if (coin(85)) begin
        if (sew == 16) value = box16(value[15:0]);
        if (sew == 32) value = box32(value[31:0]);
      end else if (sew != 64) begin
        value = rnd64();
      end
      return value;
    endfunction

    // Register of a group of 2**log2 registers, usually aligned
    function int unsigned pick_reg(int group_log2);
      int unsigned regs;
      regs = (group_log2 > 0) ? (1 << group_log2) : 1;
      if (coin(92)) return rnd(32 / regs) * regs;
      return rnd(32);
    endfunction

    function string pick(string choices[$]);
      return choices[rnd(choices.size())];
    endfunction

    // Integer ALU instruction of the classes the block executes
    function tb_insn_t random_int_insn();
      string op;
      string form;
      int unsigned vd;
      int unsigned vs2;
      longint src1;
      bit masked;
      int dst_log2;
      int src2_log2;
      dst_log2 = cur_lmul;
      src2_log2 = cur_lmul;
      masked = coin(30);
      case (rnd(
          12
      ))
        0: begin
          op   = pick('{"vadd", "vsub", "vand", "vor", "vxor"});
          form = pick('{"vv", "vx", "vi"});
          if (op == "vsub" && form == "vi") form = "vx";
        end
        1: begin
          op   = pick('{"vrsub"});
          form = pick('{"vx", "vi"});
        end
        2: begin
          op   = pick('{"vminu", "vmin", "vmaxu", "vmax"});
          form = pick('{"vv", "vx"});
        end
        3: begin
          op   = pick('{"vsll", "vsrl", "vsra"});
          form = pick('{"vv", "vx", "vi"});
        end
        4: begin
          op   = pick('{"vadc", "vsbc", "vmerge"});
          form = pick('{"vvm", "vxm", "vim"});
          if (op == "vsbc" && form == "vim") form = "vxm";
          masked = 1'b0;
        end
        5: begin
          op = pick('{"vmadc", "vmsbc"});
          form = pick('{"vv", "vx", "vvm", "vxm"});
          masked = 1'b0;
          dst_log2 = 0;
        end
        6: begin
          op = pick('{"vmseq", "vmsne", "vmsleu", "vmsle", "vmsltu", "vmslt", "vmsgtu", "vmsgt"});
          if (op == "vmsgtu" || op == "vmsgt") form = pick('{"vx", "vi"});
          else if (op == "vmsltu" || op == "vmslt") form = pick('{"vv", "vx"});
          else form = pick('{"vv", "vx", "vi"});
          dst_log2 = 0;
        end
        7: begin
          op = pick('{"vwaddu", "vwadd", "vwsubu", "vwsub"});
          form = pick('{"vv", "vx", "wv", "wx"});
          dst_log2 = cur_lmul + 1;
          if (form[0] == "w") src2_log2 = cur_lmul + 1;
        end
        8: begin
          op = pick('{"vnsrl", "vnsra"});
          form = pick('{"wv", "wx", "wi"});
          src2_log2 = cur_lmul + 1;
        end
        9: begin
          vd  = pick_reg(dst_log2);
          vs2 = pick_reg(cur_lmul - 1 - rnd(3));
          return vext(
              pick(
                  '{"vzext.vf2", "vsext.vf2", "vzext.vf4", "vsext.vf4", "vzext.vf8", "vsext.vf8"}
              ),
              vd,
              vs2,
              masked
          );
        end
        10: begin
          if (coin(50)) return vid(pick_reg(dst_log2), masked);
          return v_mv(pick('{"vmv.v.v", "vmv.v.x", "vmv.v.i"}), pick_reg(dst_log2), rnd(32));
        end
        default: begin
          op = pick('{"vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"});
          return v_op({op, ".mm"}, rnd(32), rnd(32), rnd(32));
        end
      endcase
      vd  = pick_reg(dst_log2);
      vs2 = pick_reg(src2_log2);
      case (form[form.len()-1])
        "x": src1 = coin(30) ? rnd(64) : rnd64();
        "i": src1 = rnd(32);
        "m":
        src1 = (form[form.len()-2] == "x") ?
            rnd64() : (form[form.len()-2] == "i") ? rnd(32) : pick_reg(cur_lmul);
        default: src1 = pick_reg(cur_lmul);
      endcase
      return v_op({op, ".", form}, vd, vs2, src1, masked);
    endfunction

    // FP instruction of the classes the block executes
    function tb_insn_t random_fp_insn();
      string op;
      string form;
      int unsigned vd;
      int unsigned vs2;
      longint src1;
      bit masked;
      int dst_log2;
      int src2_log2;
      dst_log2 = cur_lmul;
      src2_log2 = cur_lmul;
      masked = coin(30);
      case (rnd(
          9
      ))
        0: begin
          op =
              pick('{"vfadd", "vfsub", "vfmin", "vfmax", "vfsgnj", "vfsgnjn", "vfsgnjx", "vfrsub"});
          form = (op == "vfrsub") ? "vf" : pick('{"vv", "vf"});
        end
        1: begin
          op = pick('{"vmfeq", "vmfne", "vmflt", "vmfle", "vmfgt", "vmfge"});
          form = (op == "vmfgt" || op == "vmfge") ? "vf" : pick('{"vv", "vf"});
          dst_log2 = 0;
        end
        2: return vfclass(pick_reg(dst_log2), pick_reg(src2_log2), masked);
        3: begin
          if (coin(50))
            return v_op("vfmerge.vfm", pick_reg(dst_log2), pick_reg(src2_log2), fp_scalar(cur_sew));
          return v_mv("vfmv.v.f", pick_reg(dst_log2), fp_scalar(cur_sew));
        end
        4: begin
          op = pick('{"vfwadd", "vfwsub"});
          form = pick('{"vv", "vf", "wv", "wf"});
          dst_log2 = cur_lmul + 1;
          if (form[0] == "w") src2_log2 = cur_lmul + 1;
        end
        5, 6: begin
          op = pick(
              '{
                  "vfmacc",
                  "vfnmacc",
                  "vfmsac",
                  "vfnmsac",
                  "vfmadd",
                  "vfnmadd",
                  "vfmsub",
                  "vfnmsub",
                  "vfmul"
              }
          );
          form = pick('{"vv", "vf"});
        end
        default: begin
          op = pick('{"vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac", "vfwmul"});
          form = pick('{"vv", "vf"});
          dst_log2 = cur_lmul + 1;
        end
      endcase
      vd = pick_reg(dst_log2);
      vs2 = pick_reg(src2_log2);
      src1 = (form[form.len()-1] == "f") ? longint'(fp_scalar(cur_sew)) :
          longint'(pick_reg(cur_lmul));
      return v_op({op, ".", form}, vd, vs2, src1, masked);
    endfunction

    // Memory instruction in the data pages
    function tb_insn_t random_mem_insn();
      int unsigned eew;
      longint unsigned addr;
      int unsigned nf;
      bit store;
      eew   = 8 << rnd(4);
      store = coin(40);
      addr  = data_base + rnd(data_pages * 4096 - 1024);
      if (coin(93)) addr = addr & ~longint'(eew / 8 - 1);
      case (rnd(
          6
      ))
        0, 1, 2: begin
          if (store)
            return vse(eew, pick_reg(cur_lmul + $clog2(eew) - $clog2(cur_sew)), addr, coin(30));
          return vle(eew, pick_reg(cur_lmul + $clog2(eew) - $clog2(cur_sew)), addr, coin(30));
        end
        3, 4: begin
          nf = 1 << rnd(4);
          if (store) return vsr(nf, pick_reg($clog2(nf)), addr);
          return vlre(nf, eew, pick_reg($clog2(nf)), addr);
        end
        default: begin
          if (store) return vsm(rnd(32), addr);
          return vlm(rnd(32), addr);
        end
      endcase
    endfunction

    // Occasional configuration change or CSR access
    function tb_insn_t random_config_insn(bit fp_only);
      int unsigned sew;
      int lmul_log2;
      sew = fp_only ? (16 << rnd(3)) : (8 << rnd(4));
      lmul_log2 = int'(rnd(7)) - 3;
      if (lmul_log2 == -3 && coin(70)) lmul_log2 = 0;

      // Apply the bounds after the draws, so that streams without them stay as they were
      if (held_sew != 0) sew = held_sew;
      if (lmul_log2 < lmul_floor) lmul_log2 = lmul_floor;
      if (lmul_log2 > lmul_ceiling) lmul_log2 = lmul_ceiling;

      case (rnd(
          10
      ))
        0: return vsetivli(rnd(32), 10'(vtypei(sew, lmul_log2, coin(50), coin(50))));
        1: return csr_op("csrrwi", CsrFrm, coin(90) ? rnd(5) : 5 + rnd(3));
        2: return csr_op("csrrwi", CsrVxrm, rnd(4));
        3: begin
          logic [11:0] csrs[6] = '{CsrFflags, CsrVl, CsrVtype, CsrVstart, CsrFcsr, CsrVcsr};
          return csr_read(csrs[rnd(6)]);
        end
        4: return csr_op("csrrwi", CsrVstart, rnd(8));
        5: return csr_op("csrrwi", CsrFflags, 0);
        default: begin
          int unsigned vlmax;
          vlmax = vlmax_of(sew, lmul_log2);
          cur_sew = sew;
          cur_lmul = lmul_log2;
          return vsetvli(
              coin(
                  15
              ) ? rnd(
                  3
              ) : coin(
                  20
              ) ? vlmax + rnd(
                  40
              ) : 1 + rnd(
                  vlmax + 1
              ),
              vtypei(
                  sew, lmul_log2, coin(50), coin(50))
          );
        end
      endcase
    endfunction

    // Random stream from the chosen classes
    function void add_random(ref tb_program_t stream, input int unsigned count,
                             input int unsigned int_pct, input int unsigned fp_pct,
                             input int unsigned mem_pct);
      for (int i = 0; i < count; i++) begin
        int unsigned draw;
        draw = rnd(100);
        if (draw < 8) begin
          stream.push_back(random_config_insn(fp_pct > int_pct));
        end else if (draw < 8 + int_pct * 92 / 100) begin
          stream.push_back(random_int_insn());
        end else if (draw < 8 + (int_pct + fp_pct) * 92 / 100) begin
          stream.push_back(random_fp_insn());
        end else begin
          stream.push_back(random_mem_insn());
        end
      end
    endfunction


    // Integer value that saturates, overflows or divides by zero at this SEW
    function logic [63:0] int_edge(int unsigned sew);
      logic [63:0] top;
      top = 64'd1 << (sew - 1);
      case (rnd(8))
        0: return 0;
        1: return 1;
        2: return '1;
        3: return top;
        4: return top - 1;
        5: return ~top;
        6: return rnd(8);
        default: return rnd64();
      endcase
    endfunction

    // FP divide, square root, conversion or estimate
    function tb_insn_t random_fdiv_insn();
      bit masked;
      int unsigned vd;
      int unsigned vs2;
      masked = coin(30);
      case (rnd(7))
        0, 1: begin
          string op;
          string form;
          op = pick('{"vfdiv", "vfdiv", "vfrdiv"});
          form = (op == "vfrdiv") ? "vf" : pick('{"vv", "vf"});
          vd = pick_reg(cur_lmul);
          vs2 = pick_reg(cur_lmul);
          return v_op({op, ".", form}, vd, vs2,
                      (form == "vf") ? longint'(fp_scalar(cur_sew)) : longint'(pick_reg(cur_lmul)),
                      masked);
        end
        2: return vfunary(pick('{"vfsqrt.v", "vfrec7.v", "vfrsqrt7.v"}), pick_reg(cur_lmul),
                          pick_reg(cur_lmul), masked);
        3:
        return vfunary(pick('{"vfcvt.xu.f.v", "vfcvt.x.f.v", "vfcvt.f.xu.v", "vfcvt.f.x.v",
                              "vfcvt.rtz.xu.f.v", "vfcvt.rtz.x.f.v"}),
                       pick_reg(cur_lmul), pick_reg(cur_lmul), masked);
        4:
        return vfunary(pick('{"vfwcvt.xu.f.v", "vfwcvt.x.f.v", "vfwcvt.f.xu.v", "vfwcvt.f.x.v",
                              "vfwcvt.f.f.v", "vfwcvt.rtz.xu.f.v", "vfwcvt.rtz.x.f.v"}),
                       pick_reg(cur_lmul + 1), pick_reg(cur_lmul), masked);
        5:
        return vfunary(pick('{"vfncvt.xu.f.w", "vfncvt.x.f.w", "vfncvt.f.xu.w", "vfncvt.f.x.w",
                              "vfncvt.f.f.w", "vfncvt.rod.f.f.w", "vfncvt.rtz.xu.f.w",
                              "vfncvt.rtz.x.f.w"}),
                       pick_reg(cur_lmul), pick_reg(cur_lmul + 1), masked);
        default: return csr_op("csrrwi", CsrFrm, coin(92) ? rnd(5) : 5 + rnd(3));
      endcase
    endfunction

    // Integer multiply, multiply-add, divide or fixed-point instruction
    function tb_insn_t random_intmul_insn();
      string op;
      string form;
      bit masked;
      int dst_log2;
      int src2_log2;
      longint src1;
      masked = coin(30);
      dst_log2 = cur_lmul;
      src2_log2 = cur_lmul;
      case (rnd(8))
        0: op = pick('{"vmul", "vmulh", "vmulhu", "vmulhsu"});
        1: op = pick('{"vmacc", "vnmsac", "vmadd", "vnmsub"});
        2: op = pick('{"vdiv", "vdivu", "vrem", "vremu"});
        3: begin
          op = pick('{"vwmul", "vwmulu", "vwmulsu", "vwmacc", "vwmaccu", "vwmaccsu", "vwmaccus"});
          dst_log2 = cur_lmul + 1;
        end
        4: op = pick('{"vsaddu", "vsadd", "vssubu", "vssub", "vsmul"});
        5: op = pick('{"vaadd", "vaaddu", "vasub", "vasubu", "vssrl", "vssra"});
        6: begin
          op = pick('{"vnclip", "vnclipu"});
          src2_log2 = cur_lmul + 1;
        end
        default: return csr_op("csrrwi", CsrVxrm, rnd(4));
      endcase
      if (op == "vwmaccus") form = "vx";
      else if (op == "vssrl" || op == "vssra" || op == "vsaddu" || op == "vsadd")
        form = pick('{"vv", "vx", "vi"});
      else if (op == "vnclip" || op == "vnclipu") form = pick('{"wv", "wx", "wi"});
      else form = pick('{"vv", "vx"});
      case (form[1])
        "x": src1 = longint'(int_edge(cur_sew));
        "i": src1 = coin(50) ? rnd(32) : (coin(50) ? 15 : 16);
        default: src1 = pick_reg(cur_lmul);
      endcase
      return v_op({op, ".", form}, pick_reg(dst_log2), pick_reg(src2_log2), src1, masked);
    endfunction

    // Fill a register group with one edge value, so operands meet the saturation and divide cases
    function tb_insn_t random_edge_fill();
      return v_mv("vmv.v.x", pick_reg(cur_lmul), int_edge(cur_sew));
    endfunction

    // Permute, mask or reduction instruction
    function tb_insn_t random_permute_insn();
      bit masked;
      int unsigned vlmax;
      masked = coin(30);
      vlmax = vlmax_of(cur_sew, cur_lmul);
      case (rnd(11))
        0: begin
          string op;
          string form;
          op = pick('{"vslideup", "vslidedown"});
          form = pick('{"vx", "vi"});
          return v_op({op, ".", form}, pick_reg(cur_lmul), pick_reg(cur_lmul),
                      (form == "vi") ? rnd(32) : (coin(80) ? rnd(vlmax + 2) : rnd64()), masked);
        end
        1: begin
          if (coin(50)) begin
            return v_op(pick('{"vslide1up.vx", "vslide1down.vx"}), pick_reg(cur_lmul),
                        pick_reg(cur_lmul), rnd64(), masked);
          end
          return v_op(pick('{"vfslide1up.vf", "vfslide1down.vf"}), pick_reg(cur_lmul),
                      pick_reg(cur_lmul), fp_scalar(cur_sew), masked);
        end
        2: begin
          string form;
          form = pick('{"vv", "vx", "vi"});
          return v_op({"vrgather.", form}, pick_reg(cur_lmul), pick_reg(cur_lmul),
                      (form == "vv") ? pick_reg(cur_lmul) :
                      (form == "vi") ? rnd(32) : (coin(70) ? rnd(vlmax + 4) : rnd64()), masked);
        end
        3: begin
          int idx_log2;
          idx_log2 = cur_lmul + 4 - $clog2(cur_sew);
          return v_op("vrgatherei16.vv", pick_reg(cur_lmul), pick_reg(cur_lmul),
                      pick_reg(idx_log2), masked);
        end
        4: return vcompress(pick_reg(cur_lmul), pick_reg(cur_lmul), rnd(32));
        5: begin
          if (coin(50)) return vmunary("viota.m", pick_reg(cur_lmul), rnd(32), masked);
          return vmunary(pick('{"vmsbf.m", "vmsif.m", "vmsof.m"}), rnd(32), rnd(32), masked);
        end
        6: return coin(50) ? vcpop(rnd(32), masked) : vfirst(rnd(32), masked);
        7, 8: begin
          string op;
          op = pick('{"vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin",
                      "vredmaxu", "vredmax", "vwredsumu", "vwredsum"});
          return v_op({op, ".vs"}, rnd(32), pick_reg(cur_lmul), rnd(32), masked);
        end
        9: begin
          string op;
          op = pick('{"vfredusum", "vfredosum", "vfredmin", "vfredmax", "vfwredusum",
                      "vfwredosum"});
          return v_op({op, ".vs"}, rnd(32), pick_reg(cur_lmul), rnd(32), masked);
        end
        default: return csr_op("csrrwi", CsrVstart, coin(60) ? rnd(4) : rnd(32));
      endcase
    endfunction

    // Fit most segment accesses into the register file, so that few of them are illegal
    function void fit_segment(inout int unsigned nf, inout int unsigned vd, input int emul_log2);
      int unsigned regs;
      regs = (emul_log2 > 0) ? 1 << emul_log2 : 1;
      if (nf == 1 || coin(10)) return;
      if (nf * regs > 8) nf = 8 / regs;
      if (nf < 2) nf = 1;
      if (vd + nf * regs > 32) vd = (32 - nf * regs) & ~(regs - 1);
    endfunction

    // Strided, indexed, segment or fault-only-first access, with its index setup where needed
    function void add_mem_ext(ref tb_program_t stream);
      int unsigned eew;
      int unsigned nf;
      int unsigned vd;
      int emul_log2;
      bit store;
      bit masked;
      longint unsigned addr;
      store = coin(40);
      masked = coin(25);
      nf = coin(35) ? 2 + rnd(7) : 1;
      addr = data_base + 4096 + rnd((data_pages - 6) * 4096);
      case (rnd(5))
        0, 1: begin
          longint stride;
          eew = 8 << rnd(4);
          emul_log2 = cur_lmul + $clog2(eew) - $clog2(cur_sew);
          if (coin(93)) addr = addr & ~longint'(eew / 8 - 1);
          case (rnd(6))
            0: stride = 0;
            1: stride = eew / 8;
            2: stride = -longint'(eew / 8) * (1 + rnd(4));
            3: stride = 4096 + eew / 8;
            4: stride = coin(30) ? rnd(200) : rnd(64) * eew / 8;
            default: stride = nf * eew / 8 * (1 + rnd(3));
          endcase
          vd = pick_reg(emul_log2 > 0 ? emul_log2 : 0);
          fit_segment(nf, vd, emul_log2);
          stream.push_back(vstrided(store, eew, vd, addr, stride, masked, nf));
        end
        2, 3: begin
          int unsigned idx_eew;
          int idx_log2;
          int unsigned vs2;
          int unsigned idx_vlmax;
          idx_eew = 8 << rnd(4);
          idx_log2 = cur_lmul + $clog2(idx_eew) - $clog2(cur_sew);
          if (idx_log2 < -3 || idx_log2 > 3) idx_log2 = 0;
          vs2 = pick_reg(idx_log2);
          vd = pick_reg(cur_lmul > 0 ? cur_lmul : 0);
          fit_segment(nf, vd, cur_lmul);
          idx_vlmax = vlmax_of(idx_eew, idx_log2);
          if (coin(93)) addr = addr & ~longint'(cur_sew / 8 - 1);

          // Keep the offsets within a few pages, mostly element aligned
          stream.push_back(vsetvli(idx_vlmax, vtypei(idx_eew, idx_log2)));
          stream.push_back(v_op("vand.vx", vs2, vs2, coin(90) ? (64'h3ff8 & ~longint'(cur_sew / 8 - 1))
                                                            : 64'h3fff));
          stream.push_back(vsetvli(1 + rnd(vlmax_of(cur_sew, cur_lmul) + 8),
                                   vtypei(cur_sew, cur_lmul, coin(50), coin(50))));
          stream.push_back(vindexed(store, coin(50), idx_eew, vd, addr, vs2, masked, nf));
        end
        default: begin
          eew = 8 << rnd(4);
          emul_log2 = cur_lmul + $clog2(eew) - $clog2(cur_sew);
          vd = pick_reg(emul_log2 > 0 ? emul_log2 : 0);
          fit_segment(nf, vd, emul_log2);
          if (coin(50)) stream.push_back(vleff(eew, vd, addr & ~longint'(eew / 8 - 1), masked, nf));
          else if (store) stream.push_back(vse(eew, vd, addr & ~longint'(eew / 8 - 1), masked, nf));
          else stream.push_back(vle(eew, vd, addr & ~longint'(eew / 8 - 1), masked, nf));
        end
      endcase
    endfunction

    // Random stream of one new class group with configuration changes and chains around it
    function void add_random_class(ref tb_program_t stream, input string kind,
                                   input int unsigned count);
      for (int i = 0; i < count; i++) begin
        int unsigned draw;
        draw = rnd(100);
        if (draw < 8) begin
          stream.push_back(random_config_insn(kind == "fdiv"));
          continue;
        end
        if (draw < 16) begin
          stream.push_back((kind == "fdiv") ? random_fp_insn() : random_int_insn());
          continue;
        end
        case (kind)
          "fdiv": add_chained(stream, random_fdiv_insn());
          "intmul": begin
            if (coin(15)) stream.push_back(random_edge_fill());
            add_chained(stream, random_intmul_insn());
          end
          "permute": add_chained(stream, random_permute_insn());
          default: begin
            if (coin(25)) stream.push_back(random_mem_insn());
            else add_mem_ext(stream);
          end
        endcase
      end
    endfunction

    // Put a producer of the source before an instruction and a reader of its result after it
    function void add_chained(ref tb_program_t stream, input tb_insn_t insn);
      int unsigned vd;
      int unsigned vs2;
      vd  = insn.insn[11:7];
      vs2 = insn.insn[24:20];
      if (insn.insn[6:0] == OpcodeV && coin(30)) stream.push_back(v_op("vadd.vi", vs2, vs2, 1));
      stream.push_back(insn);
      if (insn.insn[6:0] == OpcodeV && coin(40)) stream.push_back(v_op("vxor.vv", pick_reg(cur_lmul), vd, vd));
    endfunction

    // ---------------------------------------------------------------------------
    // Bad inputs of the robustness stream
    // ---------------------------------------------------------------------------

    // Shape that vsetvli accepts, with LMUL between floor and ceiling where SEW allows it
    function void pick_shape(output int unsigned sew, output int lmul_log2, input int floor,
                             input int ceiling);
      int low;
      sew = 8 << rnd(4);
      low = $clog2(sew) - 6;
      if (low < floor) low = floor;
      if (ceiling < low) ceiling = low;
      lmul_log2 = low + int'(rnd(ceiling - low + 1));
    endfunction

    // Signaling NaN with a random sign and a nonzero payload
    function logic [63:0] fp_signaling(int unsigned sew);
      logic [63:0] payload;
      payload = rnd64() | 64'd1;
      case (sew)
        16: return {48'd0, 1'(rnd(2)), 5'h1f, 1'b0, payload[8:0]};
        32: return {32'd0, 1'(rnd(2)), 8'hff, 1'b0, payload[21:0]};
        default: return {1'(rnd(2)), 11'h7ff, 1'b0, payload[50:0]};
      endcase
    endfunction

    // Subnormal with a random sign and a nonzero fraction, often a single low bit
    function logic [63:0] fp_subnormal(int unsigned sew);
      logic [63:0] fraction;
      fraction = coin(25) ? 64'd1 << rnd(10) : rnd64() >> rnd(12);
      if (fraction[9:0] == '0) fraction[0] = 1'b1;
      case (sew)
        16: return {48'd0, 1'(rnd(2)), 5'h00, fraction[9:0]};
        32: return {32'd0, 1'(rnd(2)), 8'h00, fraction[22:0]};
        default: return {1'(rnd(2)), 11'h000, fraction[51:0]};
      endcase
    endfunction

    // FP value of a page that feeds the bad-input stream
    function logic [63:0] fp_edge(int unsigned sew);
      case (rnd(10))
        0, 1, 2, 3: return fp_subnormal(sew);
        4, 5: return fp_signaling(sew);
        6, 7: return fp_special(sew);
        default: return rnd64();
      endcase
    endfunction

    // A .vf scalar that is a signaling NaN or a subnormal, or that is not NaN-boxed
    function logic [63:0] bad_fp_scalar(int unsigned sew);
      logic [63:0] value;
      logic [63:0] upper;
      value = coin(50) ? fp_signaling(sew) : fp_subnormal(sew);
      if (sew == 64) return value;
      upper = rnd64() & ~(64'd1 << 63);
      case (rnd(4))
        0, 1: return (sew == 16) ? box16(value[15:0]) : box32(value[31:0]);
        2: return (sew == 16) ? {upper[63:16], value[15:0]} : {upper[63:32], value[31:0]};
        default: return (sew == 16) ? box32({16'h0000, value[15:0]}) : {32'd0, value[31:0]};
      endcase
    endfunction

    // FP instruction or scalar move that takes a bad .vf scalar
    function tb_insn_t bad_scalar_fp_insn();
      string op;
      string form;
      int dst_log2;
      int src2_log2;
      bit masked;
      logic [63:0] scalar;
      masked = coin(25);
      dst_log2 = cur_lmul;
      src2_log2 = cur_lmul;
      scalar = bad_fp_scalar(cur_sew);
      form = "vf";
      case (rnd(9))
        0: op = pick('{"vfadd", "vfsub", "vfrsub", "vfmin", "vfmax", "vfsgnj", "vfsgnjn", "vfsgnjx"});
        1: op = pick('{"vfmul", "vfdiv", "vfrdiv"});
        2: begin
          op = pick('{"vmfeq", "vmfne", "vmflt", "vmfle", "vmfgt", "vmfge"});
          dst_log2 = 0;
        end
        3: op = pick('{"vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub",
                       "vfnmsub"});
        4: begin
          op = pick('{"vfwadd", "vfwsub", "vfwmul", "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"});
          dst_log2 = cur_lmul + 1;
          if ((op == "vfwadd" || op == "vfwsub") && coin(50)) begin
            form = "wf";
            src2_log2 = cur_lmul + 1;
          end
        end
        5: return v_op("vfmerge.vfm", pick_reg(dst_log2), pick_reg(src2_log2), scalar);
        6: return v_mv("vfmv.v.f", pick_reg(dst_log2), scalar);
        7: op = pick('{"vfslide1up", "vfslide1down"});
        default: return vfmv_s_f(rnd(32), scalar);
      endcase
      return v_op({op, ".", form}, pick_reg(dst_log2), pick_reg(src2_log2), scalar, masked);
    endfunction

    // FP instruction that reads the given source groups, widening forms included
    function tb_insn_t fp_insn_on(int unsigned vs2, int unsigned vs1);
      bit masked;
      int wide_log2;
      masked = coin(25);
      wide_log2 = cur_lmul + 1;
      case (rnd(8))
        0: return v_op(pick('{"vfadd.vv", "vfsub.vv", "vfmul.vv", "vfdiv.vv", "vfmin.vv", "vfmax.vv",
                              "vfsgnjx.vv"}), pick_reg(cur_lmul), vs2, vs1, masked);
        1: return v_op(pick('{"vmfeq.vv", "vmfne.vv", "vmflt.vv", "vmfle.vv"}), rnd(32), vs2, vs1,
                       masked);
        2: return v_op(pick('{"vfmacc.vv", "vfnmsac.vv", "vfmadd.vv", "vfnmsub.vv"}),
                       pick_reg(cur_lmul), vs2, vs1, masked);
        3: return vfunary(pick('{"vfsqrt.v", "vfrec7.v", "vfrsqrt7.v", "vfcvt.x.f.v",
                                 "vfcvt.rtz.xu.f.v"}), pick_reg(cur_lmul), vs2, masked);
        4: return v_op(pick('{"vfwadd.vv", "vfwsub.vv", "vfwmul.vv", "vfwmacc.vv", "vfwnmsac.vv"}),
                       pick_reg(wide_log2), vs2, vs1, masked);
        5: return vfunary(pick('{"vfwcvt.f.f.v", "vfwcvt.x.f.v", "vfwcvt.rtz.xu.f.v"}),
                          pick_reg(wide_log2), vs2, masked);
        6: return v_op(pick('{"vfredusum.vs", "vfredosum.vs", "vfredmin.vs", "vfredmax.vs",
                              "vfwredusum.vs", "vfwredosum.vs"}), rnd(32), vs2, vs1, masked);
        default: return vfclass(pick_reg(cur_lmul), vs2, masked);
      endcase
    endfunction

    // Reserved encoding: a random OP-V word, or a load or store with a reserved field
    function tb_insn_t reserved_insn(longint unsigned base);
      int unsigned eew;
      logic [4:0] code;
      logic [4:0] codes[$];
      eew = 8 << rnd(4);
      case (rnd(8))
        0, 1, 2:
        return raw(enc_opv(6'(rnd(64)), 1'(rnd(2)), rnd(32), rnd(32), 3'(rnd(7)), rnd(32)), rnd64(),
                   0, fp_scalar(cur_sew));

        // mew set
        3:
        return raw(enc_mem(coin(50), 1 + rnd(8), 2'(rnd(4)), 1'(rnd(2)), 5'(rnd(32)), eew, rnd(32))
                   | 32'h1000_0000, base, 64'd8);

        // Reserved lumop or sumop, and a unit-stride store with the fault-only-first code
        4: begin
          for (int c = 0; c < 32; c++) begin
            if (!(c inside {0, 8, 11, 16})) codes.push_back(5'(c));
          end
          code = coin(15) ? 5'b10000 : codes[rnd(codes.size())];
          return raw(enc_mem(code == 5'b10000 || coin(50), 1, 2'b00, 1'(rnd(2)), code, eew, rnd(32)),
                     base);
        end

        // Whole-register access with a reserved field count, width or mask
        5: begin
          int unsigned odd_counts[4] = '{3, 5, 6, 7};
          case (rnd(3))
            0:
            return raw(enc_mem(coin(50), odd_counts[rnd(4)], 2'b00, 1'b1, 5'b01000, eew, 8 * rnd(4)),
                       base);
            1: return raw(enc_mem(1'b1, 1 << rnd(4), 2'b00, 1'b1, 5'b01000, 16 << rnd(3), 8), base);
            default: return raw(enc_mem(coin(50), 1, 2'b00, 1'b0, 5'b01000, eew, 8), base);
          endcase
        end

        // Mask access that is wide, masked or segmented
        6: begin
          case (rnd(3))
            0: return raw(enc_mem(coin(50), 1, 2'b00, 1'b1, 5'b01011, 16 << rnd(3), rnd(32)), base);
            1: return raw(enc_mem(coin(50), 1, 2'b00, 1'b0, 5'b01011, 8, 1 + rnd(31)), base);
            default:
            return raw(enc_mem(coin(50), 2 + rnd(7), 2'b00, 1'b1, 5'b01011, 8, rnd(24)), base);
          endcase
        end

        // Masked forms that must be unmasked
        default: begin
          case (rnd(4))
            0: return raw(enc_opv(6'b010000, 1'b0, rnd(32), 0, OpMvv, XRd));
            1: return raw(enc_opv(6'b010111, 1'b0, 8, 16, OpMvv, 24));
            2: return raw(enc_opv(6'b100111, 1'b0, 8, 1, OpIvi, 16));
            default: return raw(enc_opv(6'(24 + rnd(8)), 1'b0, rnd(32), rnd(32), OpMvv, rnd(32)));
          endcase
        end
      endcase
    endfunction

    // A vtype and an instruction whose operand EEW and EMUL it cannot hold
    function void add_bad_shape(ref tb_program_t stream, input longint unsigned base);
      int unsigned avl;
      int unsigned sew;
      int unsigned eew;
      int ratio;
      int lmul_log2;
      avl = 1 + rnd(64);
      case (rnd(9))

        // Data EMUL above 8
        0: begin
          sew = 8 << rnd(3);
          ratio = 1 + int'(rnd(4 - $clog2(sew / 4)));
          eew = sew << ratio;
          lmul_log2 = 4 - ratio + int'(rnd(ratio));
          stream.push_back(set_vtype(avl, sew, lmul_log2));
          case (rnd(4))
            0: stream.push_back(vle(eew, 8 * rnd(4), base, coin(30)));
            1: stream.push_back(vse(eew, 8 * rnd(4), base, coin(30)));
            2: stream.push_back(vstrided(coin(50), eew, 8 * rnd(4), base, eew / 8));
            default: stream.push_back(vleff(eew, 8 * rnd(4), base));
          endcase
        end

        // Segment group above eight registers
        1: begin
          int unsigned regs;
          sew = 8 << rnd(4);
          lmul_log2 = 1 + int'(rnd(3));
          regs = 1 << lmul_log2;
          stream.push_back(set_vtype(avl, sew, lmul_log2));
          stream.push_back(vle(sew, 0, base, 1'b0, 8 / regs + 1 + rnd(8 - 8 / regs)));
        end

        // Index EMUL above 8
        2: begin
          lmul_log2 = 1 + int'(rnd(3));
          ratio = 4 - lmul_log2 + int'(rnd(lmul_log2));
          stream.push_back(set_vtype(avl, 8, lmul_log2));
          stream.push_back(vindexed(coin(40), coin(50), 8 << ratio, 8 * rnd(2), base, 16));
        end

        // Widening at LMUL 8
        3: begin
          sew = 8 << rnd(3);
          stream.push_back(set_vtype(avl, sew, 3));
          if (sew > 8 && coin(50)) stream.push_back(v_op(pick('{"vfwadd.vv", "vfwmul.vv"}), 0, 8, 16));
          else stream.push_back(v_op(pick('{"vwadd.vv", "vwmulu.vv", "vwaddu.wv"}), 0, 8, 16));
        end

        // FP widening and narrowing at SEW 64, integer narrowing at SEW 64
        4: begin
          stream.push_back(set_vtype(avl, 64, int'(rnd(3))));
          case (rnd(4))
            0: stream.push_back(v_op("vfwadd.vv", 0, 8, 16));
            1: stream.push_back(vfunary("vfwcvt.f.f.v", 0, 8));
            2: stream.push_back(v_op("vfwmacc.vf", 0, 8, bad_fp_scalar(64)));
            default: stream.push_back(v_op(pick('{"vnsrl.wi", "vnclipu.wi"}), 0, 8, 1));
          endcase
        end

        // Narrowing at LMUL 8, whose wide source would need sixteen registers
        5: begin
          sew = 8 << rnd(3);
          stream.push_back(set_vtype(avl, sew, 3));
          if (sew > 8 && coin(50)) stream.push_back(vfunary("vfncvt.f.f.w", 0, 16));
          else stream.push_back(v_op(pick('{"vnsrl.wv", "vnsra.wi", "vnclip.wx"}), 0, 16, 8));
        end

        // Extension with a source EEW below 8
        6: begin
          sew = 8 << rnd(3);
          stream.push_back(set_vtype(avl, sew, 0));
          case (sew)
            8: stream.push_back(vext(pick('{"vzext.vf2", "vsext.vf4", "vzext.vf8"}), 8, 16));
            16: stream.push_back(vext(pick('{"vsext.vf4", "vzext.vf8"}), 8, 16));
            default: stream.push_back(vext(pick('{"vzext.vf8", "vsext.vf8"}), 8, 16));
          endcase
        end

        // vrgatherei16 index EMUL above 8
        7: begin
          stream.push_back(set_vtype(avl, 8, 3));
          stream.push_back(v_op("vrgatherei16.vv", 0, 8, 16));
        end

        // FP at SEW 8, or a group not aligned to LMUL
        default: begin
          if (coin(50)) begin
            stream.push_back(set_vtype(avl, 8, int'(rnd(3))));
            stream.push_back(random_fp_insn());
          end else begin
            int unsigned regs;
            lmul_log2 = 1 + int'(rnd(3));
            regs = 1 << lmul_log2;
            stream.push_back(set_vtype(avl, 8 << rnd(4), lmul_log2));
            stream.push_back(v_op(pick('{"vadd.vv", "vmul.vv", "vsll.vv"}), regs * rnd(32 / regs) + 1,
                                  regs * rnd(32 / regs), regs * rnd(32 / regs)));
          end
        end
      endcase
    endfunction

    // A shape and an instruction whose source and destination overlap against the rules
    function void add_bad_overlap(ref tb_program_t stream, input longint unsigned base);
      int unsigned sew;
      int lmul_log2;
      int unsigned regs;
      int unsigned group;
      pick_shape(sew, lmul_log2, -1, 2);
      if (sew == 64) sew = 32;
      if (lmul_log2 < 0 && sew > 16) lmul_log2 = 0;
      regs = (lmul_log2 > 0) ? 1 << lmul_log2 : 1;
      group = 2 * regs * rnd(16 / regs);
      stream.push_back(set_vtype(1 + rnd(vlmax_of(sew, lmul_log2)), sew, lmul_log2));
      case (rnd(6))

        // Widening destination over the lowest part of a source
        0: begin
          if (sew > 8 && coin(40))
            stream.push_back(v_op(pick('{"vfwadd.vv", "vfwmul.vv", "vfwmacc.vv"}), group, group,
                                  group + 2 * regs));
          else if (coin(50))
            stream.push_back(v_op(pick('{"vwadd.vv", "vwmulu.vv", "vwmacc.vv"}), group,
                                  group + 2 * regs, group));
          else stream.push_back(v_op(pick('{"vwaddu.vx", "vwsub.vx"}), group, group, rnd64()));
        end

        // Narrowing destination over the upper part of its source
        1: begin
          if (lmul_log2 < 0) stream.push_back(set_vtype(16, sew, 0));
          if (sew > 8 && coin(40)) stream.push_back(vfunary("vfncvt.f.f.w", group + regs, group));
          else stream.push_back(v_op(pick('{"vnsrl.wv", "vnsra.wi", "vnclipu.wx"}), group + regs,
                                     group, 2 * regs + group));
        end

        // Masked write over v0, and v0 as the carry destination
        2: begin
          case (rnd(4))
            0: stream.push_back(v_op(pick('{"vadd.vv", "vsub.vv", "vmul.vv"}), 0, 2 * regs,
                                     4 * regs, 1'b1));
            1: stream.push_back(vle(sew, 0, base, 1'b1));
            2: stream.push_back(v_op(pick('{"vadc.vvm", "vmerge.vvm", "vsbc.vvm"}), 0, 2 * regs,
                                     4 * regs));
            default: stream.push_back(vext("vzext.vf2", 0, 2 * regs, 1'b1));
          endcase
        end

        // Destination over a source where the instruction forbids any overlap
        3: begin
          case (rnd(5))
            0: stream.push_back(v_op(pick('{"vslideup.vx", "vslide1up.vx"}), group, group, rnd(8),
                                     coin(30)));
            1: stream.push_back(v_op("vrgather.vv", group, 2 * regs + group, group));
            2: stream.push_back(vcompress(group, 2 * regs + group, group));
            3: stream.push_back(vmunary("viota.m", group, group));
            default: stream.push_back(vmunary(pick('{"vmsbf.m", "vmsif.m", "vmsof.m"}), 4, 4));
          endcase
        end

        // Mask destination inside a source group but not at its base
        4: begin
          if (regs == 1) begin
            stream.push_back(set_vtype(1 + rnd(32), sew, 1));
            regs = 2;
          end
          stream.push_back(v_op(pick('{"vmseq.vv", "vmslt.vx", "vmadc.vv"}), group + 1, group,
                                2 * regs + group));
        end

        // Indexed segment load over its index, or a wider data group over a narrower index
        default: begin
          if (coin(50)) stream.push_back(vindexed(1'b0, coin(50), sew, group, base, group, 1'b0, 2));
          else if (sew > 8) stream.push_back(vindexed(1'b0, coin(50), 8, group, base, group));
          else stream.push_back(vindexed(1'b0, coin(50), 8, group, base, group, 1'b0, 3));
        end
      endcase
    endfunction

    // Reserved vtype, then instructions under vill, then a valid vtype again
    function void add_vill(ref tb_program_t stream, input longint unsigned base);
      logic [63:0] bad;
      int unsigned sew;
      int lmul_log2;
      case (rnd(6))
        0: bad = 64'h4 | (64'(rnd(4)) << 3);
        1: bad = 64'h20 | 64'(rnd(32));
        2: bad = (64'd1 << (8 + rnd(55))) | 64'(rnd(64));
        3: begin
          logic [7:0] fractions[6] = '{8'h1f, 8'h1e, 8'h1d, 8'h16, 8'h15, 8'h0d};
          bad = 64'(fractions[rnd(6)]);
        end
        4: bad = {1'b1, 63'(rnd64())};
        default: bad = '0;
      endcase
      if (bad == '0) begin
        if (coin(50)) stream.push_back(vsetvli(1 + rnd(64), 11'h100 << rnd(3) | 11'(rnd(64))));
        else stream.push_back(vsetivli(rnd(32), 10'h100 << rnd(2) | 10'(rnd(64))));
      end else begin
        stream.push_back(vsetvl(rnd(600), bad));
      end

      // Vector instructions are illegal under vill, whole-register moves and accesses are not
      for (int i = 0; i < 1 + int'(rnd(4)); i++) begin
        case (rnd(8))
          0: stream.push_back(random_int_insn());
          1: stream.push_back(random_fp_insn());
          2: stream.push_back(random_mem_insn());
          3: stream.push_back(vlre(1 << rnd(4), 8 << rnd(4), 8 * rnd(4), base));
          4: stream.push_back(vmv_nr(1 << rnd(4), 8 * rnd(2), 16 + 8 * rnd(2)));
          5: stream.push_back(vmv_x_s(rnd(32)));
          6: stream.push_back(csr_read(coin(50) ? CsrVtype : CsrVl));
          default: stream.push_back(coin(50) ? vlm(rnd(32), base) : vsr(1 << rnd(4), 0, base));
        endcase
      end
      pick_shape(sew, lmul_log2, -3, 3);
      stream.push_back(set_vtype(1 + rnd(vlmax_of(sew, lmul_log2)), sew, lmul_log2));
    endfunction

    // vl of zero, then instructions of every kind that must write nothing
    function void add_vl_zero(ref tb_program_t stream, input longint unsigned base);
      int unsigned sew;
      int lmul_log2;
      pick_shape(sew, lmul_log2, -3, 3);
      if (coin(50)) stream.push_back(set_vtype(0, sew, lmul_log2, coin(50), coin(50)));
      else stream.push_back(vsetivli(0, 10'(vtypei(sew, lmul_log2, coin(50), coin(50)))));
      cur_sew  = sew;
      cur_lmul = lmul_log2;
      for (int i = 0; i < 1 + int'(rnd(4)); i++) begin
        case (rnd(7))
          0: stream.push_back(random_int_insn());
          1: stream.push_back(random_fp_insn());
          2: stream.push_back(random_mem_insn());
          3: stream.push_back(vstrided(coin(50), sew, pick_reg(lmul_log2), base, sew / 8 * rnd(4)));
          4: stream.push_back(random_permute_insn());
          5: stream.push_back(coin(50) ? vleff(sew, pick_reg(lmul_log2), base) : vlm(rnd(32), base));
          default: begin
            case (rnd(5))
              0: stream.push_back(vmv_s_x(rnd(32), rnd64()));
              1: stream.push_back(vmv_x_s(rnd(32)));
              2: stream.push_back(vfmv_s_f(rnd(32), bad_fp_scalar(sew < 16 ? 16 : sew)));
              3: stream.push_back(vfmv_f_s(rnd(32)));
              default: stream.push_back(vmv_nr(1 << rnd(4), 8 * rnd(4), 8 * rnd(4)));
            endcase
          end
        endcase
      end
    endfunction

    // vstart at or past vl, also past VLMAX, then one instruction
    function void add_vstart_past_vl(ref tb_program_t stream, input longint unsigned base);
      int unsigned sew;
      int lmul_log2;
      int unsigned vlmax;
      int unsigned vl;
      int unsigned start;
      pick_shape(sew, lmul_log2, -3, 3);
      vlmax = vlmax_of(sew, lmul_log2);
      vl = rnd((vlmax < 24) ? vlmax + 1 : 25);
      stream.push_back(set_vtype(vl, sew, lmul_log2, coin(50), coin(50)));
      start = coin(70) ? vl + rnd(8) : vlmax + rnd(512 - vlmax);
      if (start > 511) start = 511;
      if (start < 32 && coin(70)) stream.push_back(csr_op("csrrwi", CsrVstart, start));
      else stream.push_back(csr_op("csrrw", CsrVstart, start));
      case (rnd(8))
        0: stream.push_back(random_int_insn());
        1: stream.push_back(random_fp_insn());
        2: stream.push_back(random_mem_insn());
        3: stream.push_back(vstrided(coin(50), sew, pick_reg(lmul_log2), base, sew / 8 * rnd(4)));
        4: stream.push_back(random_fdiv_insn());
        5: stream.push_back(random_intmul_insn());
        6: stream.push_back(random_permute_insn());
        default: begin
          case (rnd(4))
            0: stream.push_back(vle(sew, pick_reg(lmul_log2), base, coin(30)));
            1: stream.push_back(vse(sew, pick_reg(lmul_log2), base, coin(30)));
            2: stream.push_back(vleff(sew, pick_reg(lmul_log2), base));
            default: stream.push_back(vmv_nr(1 << rnd(4), 8 * rnd(4), 8 * rnd(4)));
          endcase
        end
      endcase
    endfunction

  endclass

endpackage

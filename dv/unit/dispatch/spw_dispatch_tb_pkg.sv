// Dispatch testbench helpers

package spw_dispatch_tb_pkg;

  // Major opcodes and categories
  localparam logic [6:0] OP_V = 7'b1010111;
  localparam logic [6:0] LOAD_FP = 7'b0000111;
  localparam logic [6:0] STORE_FP = 7'b0100111;
  localparam logic [6:0] SYSTEM = 7'b1110011;
  localparam logic [6:0] OP_VE = 7'b1110111;
  localparam logic [2:0] IVV = 3'd0;
  localparam logic [2:0] FVV = 3'd1;
  localparam logic [2:0] MVV = 3'd2;
  localparam logic [2:0] IVI = 3'd3;
  localparam logic [2:0] IVX = 3'd4;
  localparam logic [2:0] FVF = 3'd5;
  localparam logic [2:0] MVX = 3'd6;

  // CSR numbers
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_ERRADDR = 12'h7C0;
  localparam logic [11:0] CSR_ERRINFO = 12'h7C1;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;

  // Encode an OP-V arithmetic instruction
  function automatic logic [31:0] opv(input logic [5:0] funct6, input logic vm,
                                      input logic [4:0] vs2, input logic [4:0] vs1,
                                      input logic [2:0] funct3, input logic [4:0] vd);
    return {funct6, vm, vs2, vs1, funct3, vd, OP_V};
  endfunction

  // Encode vsetvli, vsetivli and vsetvl
  function automatic logic [31:0] vsetvli(input logic [4:0] rd, input logic [4:0] rs1,
                                          input logic [10:0] zimm);
    return {1'b0, zimm, rs1, 3'b111, rd, OP_V};
  endfunction

  function automatic logic [31:0] vsetivli(input logic [4:0] rd, input logic [4:0] uimm,
                                           input logic [9:0] zimm);
    return {2'b11, zimm, uimm, 3'b111, rd, OP_V};
  endfunction

  function automatic logic [31:0] vsetvl(input logic [4:0] rd, input logic [4:0] rs1,
                                         input logic [4:0] rs2);
    return {7'b1000000, rs2, rs1, 3'b111, rd, OP_V};
  endfunction

  // Encode vtype immediates
  function automatic logic [10:0] vtypei(input int sew, input int lmul_code);
    logic [2:0] vsew;
    vsew = (sew == 8) ? 3'd0 : (sew == 16) ? 3'd1 : (sew == 32) ? 3'd2 : 3'd3;
    return {3'b000, 1'b0, 1'b0, vsew, 3'(lmul_code)};
  endfunction

  // Encode a CSR instruction
  function automatic logic [31:0] csr(input logic [2:0] funct3, input logic [11:0] number,
                                      input logic [4:0] rs1, input logic [4:0] rd);
    return {number, rs1, funct3, rd, SYSTEM};
  endfunction

  // Encode vector loads and stores
  function automatic logic [31:0] vmem(input logic store, input logic [2:0] nf, input logic mew,
                                       input logic [1:0] mop, input logic vm, input logic [4:0] rs2,
                                       input logic [4:0] rs1, input logic [2:0] width,
                                       input logic [4:0] vd);
    return {nf, mew, mop, vm, rs2, rs1, width, vd, store ? STORE_FP : LOAD_FP};
  endfunction

  // Classes that the RTL executes now, listed independently of the design
  function automatic bit executed(input logic [31:0] insn);
    logic [6:0] opcode;
    logic [2:0] f3;
    logic [5:0] f6;
    logic [4:0] vs1;
    opcode = insn[6:0];
    f3 = insn[14:12];
    f6 = insn[31:26];
    vs1 = insn[19:15];
    // Every vector load and store class is executed
    if (opcode == LOAD_FP || opcode == STORE_FP) return 1;
    if (opcode == SYSTEM) return 1;
    // Every element-group instruction is executed
    if (opcode == OP_VE) return 1;
    if (opcode != OP_V) return 0;
    if (f3 == 3'b111) return 1;
    if (f3 == IVV || f3 == IVX || f3 == IVI) begin
      // Permute classes and widening sums
      if (f6 == 6'b001100 || f6 == 6'b001110 || f6 == 6'b001111) return 1;
      if (f6[5:1] == 5'b11000) return f3 == IVV;
      case (f6)
        6'b000000, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110, 6'b000111,
        6'b001001, 6'b001010, 6'b001011, 6'b010000, 6'b010001, 6'b010010, 6'b010011,
        6'b010111, 6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101,
        6'b011110, 6'b011111, 6'b100101, 6'b101000, 6'b101001, 6'b101100, 6'b101101,
        6'b100000, 6'b100001, 6'b100010, 6'b100011, 6'b100111, 6'b101010, 6'b101011,
        6'b101110, 6'b101111, 6'b000001, 6'b010100, 6'b010101, 6'b110101:
        return 1;
        default: return 0;
      endcase
    end
    if (f3 == MVV || f3 == MVX) begin
      // Reductions, slide1, mask scalar results, set-first masks, viota and compress
      if (f6[5:3] == 3'b000) return f3 == MVV;
      if (f6 == 6'b001110 || f6 == 6'b001111) return f3 == MVX;
      if (f6 == 6'b010000 && f3 == MVV && (vs1 == 5'b10000 || vs1 == 5'b10001)) return 1;
      if (f6 == 6'b010100 && f3 == MVV && (vs1 inside {5'b00001, 5'b00010, 5'b00011, 5'b10000}))
        return 1;
      if (f6 == 6'b010111) return f3 == MVV;
      if (f6[5:2] == 4'b1100 || f6[5:2] == 4'b1101) return 1;
      if (f6[5:2] == 4'b0010 || f6[5:2] == 4'b1000 || f6[5:2] == 4'b1001) return 1;
      if (f6 == 6'b001100 || f6 == 6'b001101) return 1;
      if (f6[5:3] == 3'b101 && f6[0]) return 1;
      if (f6[5:3] == 3'b111) return 1;
      if (f6[5:3] == 3'b011) return f3 == MVV;
      if (f6 == 6'b010010) return f3 == MVV;
      if (f6 == 6'b010100) return f3 == MVV && vs1 == 5'b10001;
      if (f6 == 6'b010000) return (f3 == MVV) ? vs1 == 5'b00000 : 1'b1;
      return 0;
    end
    // FP reductions and slide1
    if (f6 == 6'b000001 || f6 == 6'b000011 || f6 == 6'b000101 || f6 == 6'b000111) return f3 == FVV;
    if (f6 == 6'b110001 || f6 == 6'b110011) return f3 == FVV;
    if (f6 == 6'b001110 || f6 == 6'b001111) return f3 == FVF;
    case (f6)
      6'b000000, 6'b000010, 6'b100111, 6'b000100, 6'b000110, 6'b001000, 6'b001001,
      6'b001010, 6'b011000, 6'b011001, 6'b011011, 6'b011100, 6'b011101, 6'b011111,
      6'b110000, 6'b110010, 6'b110100, 6'b110110, 6'b010111, 6'b100100, 6'b111000,
      6'b100000, 6'b100001, 6'b111011:
      return 1;
      6'b010010: return f3 == FVV;
      6'b010011: return vs1 == 5'b10000 || vs1 == 5'b00000 || vs1 == 5'b00100 || vs1 == 5'b00101;
      6'b010000: return (f3 == FVV) ? vs1 == 5'b00000 : 1'b1;
      default: return f6[5:3] == 3'b101 || f6[5:2] == 4'b1111;
    endcase
  endfunction

  // Recognize the Zvbb and Zvbc encodings
  function automatic bit is_zvb(input logic [31:0] insn);
    logic [5:0] f6;
    logic [2:0] f3;
    f6 = insn[31:26];
    f3 = insn[14:12];
    if (insn[6:0] != OP_V) return 0;
    if (f6 == 6'b000001) return f3 == IVV || f3 == IVX;
    if (f6 == 6'b010100 || f6 == 6'b010101 || f6 == 6'b110101) begin
      return f3 == IVV || f3 == IVX || f3 == IVI;
    end
    if (f6 == 6'b001100 || f6 == 6'b001101) return f3 == MVV || f3 == MVX;
    return f6 == 6'b010010 && f3 == MVV
           && (insn[19:15] inside {5'b01000, 5'b01001, 5'b01010, 5'b01100, 5'b01101, 5'b01110});
  endfunction

  // Recognize vfwcvtbf16.f.f.v, vfncvtbf16.f.f.w and vfwmaccbf16.vv and .vf
  function automatic bit is_bf16(input logic [31:0] insn);
    if (insn[6:0] != OP_V) return 0;
    if (insn[31:26] == 6'b111011) return insn[14:12] == FVV || insn[14:12] == FVF;
    return insn[31:26] == 6'b010010 && insn[14:12] == FVV
           && (insn[19:15] == 5'b01101 || insn[19:15] == 5'b11101);
  endfunction

  // Replace a BF16 encoding by its FP16 counterpart, whose rules it follows at SEW 16
  function automatic logic [31:0] fp16_counterpart(input logic [31:0] insn);
    logic [31:0] word;
    word = insn;
    if (insn[31:26] == 6'b111011) begin
      word[31:26] = 6'b111100;
    end else if (insn[19:15] == 5'b01101) begin
      word[19:15] = 5'b01100;
    end else begin
      word[19:15] = 5'b10100;
    end
    return word;
  endfunction

endpackage

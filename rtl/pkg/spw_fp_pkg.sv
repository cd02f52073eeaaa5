// Floating-point formats

package spw_fp_pkg;

  // Rounding modes, as in frm
  typedef enum logic [2:0] {
    RM_RNE   = 3'b000,
    RM_RTZ   = 3'b001,
    RM_RDN   = 3'b010,
    RM_RUP   = 3'b011,
    RM_RMM   = 3'b100,
    RM_RSVD5 = 3'b101,
    RM_RSVD6 = 3'b110,
    RM_DYN   = 3'b111
  } rm_e;

  // Accrued exception flags, in fflags bit order
  typedef struct packed {
    logic nv;
    logic dz;
    logic of;
    logic uf;
    logic nx;
  } fflags_t;

  // Packed format of one 64-bit lane word
  typedef enum logic [1:0] {
    FMT_F16 = 2'd1,
    FMT_F32 = 2'd2,
    FMT_F64 = 2'd3
  } fp_fmt_e;

  // Format geometry
  localparam int unsigned F16_EXP_W = 5;
  localparam int unsigned F16_MAN_W = 10;
  localparam int unsigned F32_EXP_W = 8;
  localparam int unsigned F32_MAN_W = 23;
  localparam int unsigned F64_EXP_W = 11;
  localparam int unsigned F64_MAN_W = 52;
  localparam int unsigned BF16_EXP_W = 8;
  localparam int unsigned BF16_MAN_W = 7;

  // Canonical quiet NaNs
  localparam logic [15:0] F16_QNAN = 16'h7e00;
  localparam logic [31:0] F32_QNAN = 32'h7fc0_0000;
  localparam logic [63:0] F64_QNAN = 64'h7ff8_0000_0000_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;

  // vfclass result bits
  localparam int unsigned CLASS_NEG_INF = 0;
  localparam int unsigned CLASS_NEG_NORM = 1;
  localparam int unsigned CLASS_NEG_SUB = 2;
  localparam int unsigned CLASS_NEG_ZERO = 3;
  localparam int unsigned CLASS_POS_ZERO = 4;
  localparam int unsigned CLASS_POS_SUB = 5;
  localparam int unsigned CLASS_POS_NORM = 6;
  localparam int unsigned CLASS_POS_INF = 7;
  localparam int unsigned CLASS_SNAN = 8;
  localparam int unsigned CLASS_QNAN = 9;

  // Check NaN-boxing of a scalar at a format, giving the canonical NaN when improperly boxed
  function automatic logic [63:0] unbox_scalar(input logic [63:0] value, input fp_fmt_e fmt);
    logic [63:0] result;
    result = value;
    unique case (fmt)
      FMT_F16: result = (&value[63:16]) ? {48'h0, value[15:0]} : {48'h0, F16_QNAN};
      FMT_F32: result = (&value[63:32]) ? {32'h0, value[31:0]} : {32'h0, F32_QNAN};
      default: result = value;
    endcase
    return result;
  endfunction

  // Check NaN-boxing of a BF16 scalar, whose substitute is the BF16 canonical NaN
  function automatic logic [63:0] unbox_scalar_bf16(input logic [63:0] value);
    return (&value[63:16]) ? {48'h0, value[15:0]} : {48'h0, BF16_QNAN};
  endfunction

endpackage

// Conversion slot behind the unit's input rules

module m33_fcvt_slot_legal
  import spw_fp_pkg::*;
#(
    parameter  int unsigned DstW = 16,
    localparam int unsigned SrcW = (2 * DstW > 64) ? 64 : 2 * DstW
) (
    input logic clk_i,
    input logic load_i,
    input logic advance_i,
    input logic [SrcW-1:0] source_i,
    input logic src_int_i,
    input logic src_signed_i,
    input logic src_half_i,
    input logic src_double_i,
    input logic dst_int_i,
    input logic dst_signed_i,
    input rm_e rm_i,
    input logic rod_i,
    output logic [DstW-1:0] result_o,
    output fflags_t flags_o
);

  logic legal;

  // Keep the loads that one_shape, legal_width and legal_byte of the unit allow at this width.
  // A 64-bit slot never narrows, a 16-bit slot widens only integers, an 8-bit slot only narrows.
  assign legal = !(src_half_i && src_double_i) && !(DstW == 64 && src_double_i) &&
      !(DstW == 16 && src_half_i && !src_int_i) && !(DstW == 8 && !src_double_i);

  spw_fcvt_slot #(
      .DstW(DstW)
  ) u_slot (
      .clk_i       (clk_i),
      .load_i      (load_i && legal),
      .advance_i   (advance_i),
      .source_i    (source_i),
      .src_int_i   (src_int_i),
      .src_signed_i(src_signed_i),
      .src_half_i  (src_half_i),
      .src_double_i(src_double_i),
      .dst_int_i   (dst_int_i),
      .dst_signed_i(dst_signed_i),
      .rm_i        (rm_i),
      .rod_i       (rod_i),
      .bf16_i      (1'b0),
      .result_o    (result_o),
      .flags_o     (flags_o)
  );

endmodule

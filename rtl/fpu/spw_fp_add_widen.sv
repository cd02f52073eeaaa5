// Exact FP widening

module spw_fp_add_widen #(
    parameter int unsigned SrcExpW = 5,
    parameter int unsigned SrcManW = 10,
    parameter int unsigned DstExpW = 8,
    parameter int unsigned DstManW = 23,
    localparam int unsigned SrcW = 1 + SrcExpW + SrcManW,
    localparam int unsigned DstW = 1 + DstExpW + DstManW
) (
    input  logic [SrcW-1:0] narrow_i,
    output logic [DstW-1:0] wide_o
);

  localparam int unsigned SrcBias = (1 << (SrcExpW - 1)) - 1;
  localparam int unsigned DstBias = (1 << (DstExpW - 1)) - 1;
  localparam int unsigned CountW = $clog2(SrcManW + 1);
  localparam logic [DstExpW-1:0] BiasDelta = DstExpW'(DstBias - SrcBias);

  logic sign;
  logic [SrcExpW-1:0] exp;
  logic [SrcManW-1:0] man;
  logic [CountW-1:0] lead_zeros;
  logic man_zero;
  logic [SrcManW-2:0] man_shifted;

  assign sign = narrow_i[SrcW-1];
  assign exp  = narrow_i[SrcW-2-:SrcExpW];
  assign man  = narrow_i[SrcManW-1:0];

  // Normalize subnormals, dropping the leading one
  spw_fp_add_lzc #(
      .Width(SrcManW)
  ) u_lzc (
      .data_i (man),
      .count_o(lead_zeros),
      .zero_o (man_zero)
  );

  assign man_shifted = (SrcManW - 1)'(man << lead_zeros);

  // Rebias the exponent and pad the fraction
  always_comb begin
    if (exp == '1) begin
      wide_o = {sign, {DstExpW{1'b1}}, man, {(DstManW - SrcManW) {1'b0}}};
    end else if (exp != '0) begin
      wide_o = {sign, DstExpW'(exp) + BiasDelta, man, {(DstManW - SrcManW) {1'b0}}};
    end else if (man_zero) begin
      wide_o = {sign, {(DstW - 1) {1'b0}}};
    end else begin
      wide_o = {
        sign, BiasDelta - DstExpW'(lead_zeros), man_shifted, {(DstManW - SrcManW + 1) {1'b0}}
      };
    end
  end

endmodule

// Normalization with the subnormal exponent floor

module spw_fma_normalize #(
    parameter int unsigned Precision = 24,
    parameter int unsigned MagnitudeW = 79,
    parameter int unsigned ExtW = 11
) (
    input logic [MagnitudeW-1:0] magnitude_i,
    input logic [MagnitudeW-1:0] floor_marker_i,
    input logic sticky_i,
    input logic signed [ExtW-1:0] top_exponent_i,
    output logic [Precision-1:0] significand_o,
    output logic round_o,
    output logic guard_o,
    output logic sticky_o,
    output logic signed [ExtW-1:0] exponent_o
);

  localparam int unsigned CountW = $clog2(MagnitudeW + 1);
  localparam int unsigned StickyW = MagnitudeW - 2 - Precision;

  logic [CountW-1:0] shift;
  logic [MagnitudeW-1:0] normalized;
  logic [StickyW-1:0] sticky_mask;

  // Count up to the leading one or the marker, whichever comes first. The marker sits at the
  // position that reaches the minimum exponent, so the shift never goes below it.
  spw_fma_lzc #(
      .Width(MagnitudeW)
  ) u_lzc (
      .bits_i (magnitude_i | floor_marker_i),
      .count_o(shift)
  );

  assign normalized = magnitude_i << shift;
  assign exponent_o = top_exponent_i - ExtW'(shift);

  assign significand_o = normalized[MagnitudeW-1-:Precision];
  assign round_o = normalized[MagnitudeW-1-Precision];
  assign guard_o = normalized[MagnitudeW-2-Precision];

  // Collect the sticky bit beside the shifter. Bit i lands below the guard bit when i + shift is
  // under StickyW.
  always_comb begin
    for (int unsigned index = 0; index < StickyW; index++) begin
      sticky_mask[index] = shift < CountW'(StickyW - index);
    end
  end

  assign sticky_o = (|(magnitude_i[StickyW-1:0] & sticky_mask)) || sticky_i;

endmodule

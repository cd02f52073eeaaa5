// Memory order to lane order

module spw_unstripe
  import spw_pkg::*;
(
    input layout_e layout_i,
    input logic [EG_W-1:0] eg_i,
    output lane_word_t [NUM_LANES-1:0] lanes_o
);

  lane_word_t [NUM_LANES-1:0] by_width[4];
  lane_word_t [NUM_LANES-1:0] by_mask;

  // Scatter element bytes at each width
  for (genvar width = 0; width < 4; width++) begin : g_width
    localparam int unsigned ElemBytes = 1 << width;
    for (genvar byte_index = 0; byte_index < EG_BYTES; byte_index++) begin : g_byte
      localparam int unsigned Elem = byte_index / ElemBytes;
      localparam int unsigned Offset = byte_index % ElemBytes;
      localparam int unsigned Lane = Elem % NUM_LANES;
      localparam int unsigned LaneByte = (Elem / NUM_LANES) * ElemBytes + Offset;
      assign by_width[width][Lane][LaneByte*8+:8] = eg_i[byte_index*8+:8];
    end
  end

  // Scatter mask bits
  for (genvar bit_index = 0; bit_index < EG_W; bit_index++) begin : g_mask
    assign by_mask[bit_index%NUM_LANES][bit_index/NUM_LANES] = eg_i[bit_index];
  end

  always_comb begin
    unique case (layout_i)
      LAYOUT_E8: lanes_o = by_width[0];
      LAYOUT_E16: lanes_o = by_width[1];
      LAYOUT_E32: lanes_o = by_width[2];
      LAYOUT_E64: lanes_o = by_width[3];
      default: lanes_o = by_mask;
    endcase
  end

endmodule

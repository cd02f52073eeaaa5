// Packed integer multiplier

module spw_int_mul
  import spw_pkg::*;
  import spw_int_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input mul_ctrl_t ctrl_i,
    input ew_e sew_i,
    input logic wide_dst_i,
    input lane_word_t a_i,
    input lane_word_t b_i,
    input lane_word_t c_i,
    input logic [1:0] vxrm_i,

    output logic valid_o,
    output lane_word_t result_o,
    output logic [7:0] sat_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned Bytes = LANE_WORD_BYTES;
  localparam int unsigned ProductW = 2 * LANE_WORD_W;
  localparam int unsigned ProductBytes = 2 * Bytes;
  localparam int unsigned PartialRows = 2 * Bytes;
  localparam int unsigned TreeRows = PartialRows + 3;
  localparam int unsigned Level1Rows = 2 * (TreeRows / 3) + TreeRows % 3;
  localparam int unsigned Level2Rows = 2 * (Level1Rows / 3) + Level1Rows % 3;
  localparam int unsigned Level3Rows = 2 * (Level2Rows / 3) + Level2Rows % 3;
  localparam int unsigned Level4Rows = 2 * (Level3Rows / 3) + Level3Rows % 3;
  localparam int unsigned Level5Rows = 2 * (Level4Rows / 3) + Level4Rows % 3;
  localparam int unsigned Level6Rows = 2 * (Level5Rows / 3) + Level5Rows % 3;

  typedef logic [ProductW-1:0] product_t;
  typedef logic [Slots-1:0] slot_mask_t;

  // Widen each element of source from ew to the next width
  function automatic lane_word_t widen(input lane_word_t source, input ew_e ew,
                                       input logic is_signed);
    lane_word_t result;
    result = '0;
    for (int unsigned w = 0; w < 3; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
          int unsigned element;
          int unsigned offset;
          element = p >> (4 + w);
          offset  = p & ((16 << w) - 1);
          if (offset < (8 << w)) begin
            result[p] = source[(element<<(3+w))+offset];
          end else begin
            result[p] = is_signed && source[(element<<(3+w))+(8<<w)-1];
          end
        end
      end
    end
    return result;
  endfunction

  // Place each element of a word in one half of its double-width product field
  function automatic product_t spread(input lane_word_t source, input ew_e ew, input logic upper);
    product_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned p = 0; p < ProductW; p++) begin
          int unsigned element;
          int unsigned offset;
          element = p >> (4 + w);
          offset  = p & ((16 << w) - 1);
          if (upper && (offset >= (8 << w))) begin
            result[p] = source[(element<<(3+w))+offset-(8<<w)];
          end
          if (!upper && (offset < (8 << w))) begin
            result[p] = source[(element<<(3+w))+offset];
          end
        end
      end
    end
    return result;
  endfunction

  // Bits at which a product field starts above bit 0
  function automatic product_t field_starts(input ew_e ew);
    product_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned p = 16 << w; p < ProductW; p += 16 << w) begin
          result[p] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, operands, partial products and two compression levels
  // ---------------------------------------------------------------------------

  lane_word_t x;
  lane_word_t y;
  lane_word_t addend;
  slot_mask_t x_negative;
  slot_mask_t y_negative;
  lane_word_t x_correction;
  lane_word_t y_correction;
  lane_word_t correction_count;
  lane_word_t round_half;
  slot_mask_t smul_overflow;
  product_t kill_1;
  logic [TreeRows-1:0][ProductW-1:0] tree_rows;
  logic [Level1Rows-1:0][ProductW-1:0] level_1;
  logic [Level2Rows-1:0][ProductW-1:0] level_2;

  always_comb begin
    // Select and widen the factors, vmadd and vnmsub multiply the old destination
    x = ctrl_i.swap ? c_i : a_i;
    y = b_i;
    addend = ctrl_i.swap ? a_i : c_i;
    if (wide_dst_i) begin
      x = widen(x, sew_i, ctrl_i.x_signed);
      y = widen(y, sew_i, ctrl_i.y_signed);
    end
    if (!ctrl_i.accumulate) begin
      addend = '0;
    end

    // Subtract the addend's complement and invert the sum, since c - p = ~(p + ~c)
    if (ctrl_i.negate) begin
      addend = ~addend;
    end

    // Signed high halves subtract the other factor once per negative factor
    x_negative = element_signs(x, ctrl_i.ew) & {Slots{ctrl_i.x_signed && !wide_dst_i}};
    y_negative = element_signs(y, ctrl_i.ew) & {Slots{ctrl_i.y_signed && !wide_dst_i}};
    x_correction = '0;
    y_correction = '0;
    correction_count = '0;
    round_half = '0;
    smul_overflow = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ctrl_i.ew == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          for (int unsigned i = 0; i < (8 << w); i++) begin
            x_correction[(k<<(3+w))+i] = x_negative[k] && !y[(k<<(3+w))+i];
            y_correction[(k<<(3+w))+i] = y_negative[k] && !x[(k<<(3+w))+i];
          end
          correction_count[k<<(3+w)] = x_negative[k] != y_negative[k];
          correction_count[(k<<(3+w))+1] = x_negative[k] && y_negative[k];
          round_half[(k<<(3+w))+(8<<w)-2] = (ctrl_i.pick == PICK_ROUNDED) && !vxrm_i[1];

          // Only the most negative value squared leaves the vsmul range
          smul_overflow[k] = (ctrl_i.pick == PICK_ROUNDED);
          for (int unsigned i = 0; i < (8 << w); i++) begin
            if ((x[(k<<(3+w))+i] != (i == (8 << w) - 1))
                || (y[(k<<(3+w))+i] != (i == (8 << w) - 1))) begin
              smul_overflow[k] = 1'b0;
            end
          end
        end
      end
    end

    // Byte products of one element, two rows per multiplier byte without overlap
    for (int unsigned j = 0; j < Bytes; j++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        tree_rows[2*j+parity] = '0;
        for (int unsigned i = parity; i < Bytes; i += 2) begin
          if ((i >> ctrl_i.ew) == (j >> ctrl_i.ew)) begin
            tree_rows[2*j+parity][8*(i+j)+:16] = x[8*i+:8] * y[8*j+:8];
          end
        end
      end
    end
    tree_rows[PartialRows] = spread(addend, ctrl_i.ew, 1'b0) |
        spread(x_correction, ctrl_i.ew, 1'b1);
    tree_rows[PartialRows+1] = spread(y_correction, ctrl_i.ew, 1'b1);
    tree_rows[PartialRows+2] = spread(round_half, ctrl_i.ew, 1'b0) |
        spread(correction_count, ctrl_i.ew, 1'b1);
    kill_1 = field_starts(ctrl_i.ew);
  end

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(TreeRows)
  ) u_level_1 (
      .rows_i(tree_rows),
      .kill_i(kill_1),
      .rows_o(level_1)
  );

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(Level1Rows)
  ) u_level_2 (
      .rows_i(level_1),
      .kill_i(kill_1),
      .rows_o(level_2)
  );

  logic s1_valid_q;
  ew_e s1_ew_q;
  mul_pick_e s1_pick_q;
  logic s1_negate_q;
  logic [1:0] s1_vxrm_q;
  slot_mask_t s1_overflow_q;
  logic [Level2Rows-1:0][ProductW-1:0] s1_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_ew_q <= ctrl_i.ew;
      s1_pick_q <= ctrl_i.pick;
      s1_negate_q <= ctrl_i.negate;
      s1_vxrm_q <= vxrm_i;
      s1_overflow_q <= smul_overflow;
      s1_rows_q <= level_2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, four compression levels and the carry-propagate add
  // ---------------------------------------------------------------------------

  product_t kill_2;
  logic [ProductBytes-1:0] field_bytes;
  logic [Level3Rows-1:0][ProductW-1:0] level_3;
  logic [Level4Rows-1:0][ProductW-1:0] level_4;
  logic [Level5Rows-1:0][ProductW-1:0] level_5;
  logic [Level6Rows-1:0][ProductW-1:0] level_6;
  product_t product;

  always_comb begin
    kill_2 = field_starts(s1_ew_q);
    field_bytes = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (s1_ew_q == ew_e'(w)) begin
        for (int unsigned j = 0; j < ProductBytes; j += 2 << w) begin
          field_bytes[j] = 1'b1;
        end
      end
    end
  end

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(Level2Rows)
  ) u_level_3 (
      .rows_i(s1_rows_q),
      .kill_i(kill_2),
      .rows_o(level_3)
  );

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(Level3Rows)
  ) u_level_4 (
      .rows_i(level_3),
      .kill_i(kill_2),
      .rows_o(level_4)
  );

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(Level4Rows)
  ) u_level_5 (
      .rows_i(level_4),
      .kill_i(kill_2),
      .rows_o(level_5)
  );

  spw_int_csa_level #(
      .Width (ProductW),
      .InRows(Level5Rows)
  ) u_level_6 (
      .rows_i(level_5),
      .kill_i(kill_2),
      .rows_o(level_6)
  );

  // verilator lint_off PINCONNECTEMPTY
  spw_int_seg_adder #(
      .Bytes(ProductBytes)
  ) u_adder (
      .x_i       (level_6[0]),
      .y_i       (level_6[1]),
      .boundary_i(field_bytes),
      .carry_i   ('0),
      .sum_o     (product),
      .carry_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  logic s2_valid_q;
  ew_e s2_ew_q;
  mul_pick_e s2_pick_q;
  logic s2_negate_q;
  logic [1:0] s2_vxrm_q;
  slot_mask_t s2_overflow_q;
  product_t s2_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ew_q <= s1_ew_q;
      s2_pick_q <= s1_pick_q;
      s2_negate_q <= s1_negate_q;
      s2_vxrm_q <= s1_vxrm_q;
      s2_overflow_q <= s1_overflow_q;
      s2_product_q <= product;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, half select, vsmul rounding and saturation
  // ---------------------------------------------------------------------------

  lane_word_t low_half;
  lane_word_t high_half;
  lane_word_t rounded;
  slot_mask_t rest_zero;
  lane_word_t result;

  always_comb begin
    low_half  = '0;
    high_half = '0;
    rounded   = '0;
    rest_zero = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (s2_ew_q == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          int unsigned field;
          int unsigned lsb;
          field = k << (4 + w);
          lsb   = k << (3 + w);
          for (int unsigned i = 0; i < (8 << w); i++) begin
            low_half[lsb+i]  = s2_product_q[field+i];
            high_half[lsb+i] = s2_product_q[field+(8<<w)+i];
            rounded[lsb+i]   = s2_product_q[field+(8<<w)-1+i];
          end

          // Find the bits below the vsmul result, with the half already added for rnu and rne
          rest_zero[k] = 1'b1;
          for (int unsigned i = 0; i < (8 << w) - 1; i++) begin
            if (s2_product_q[field+i]) begin
              rest_zero[k] = 1'b0;
            end
          end

          // Clear the lsb of an rne tie and jam it for rod
          if ((s2_vxrm_q == 2'd1) && rest_zero[k]) begin
            rounded[lsb] = 1'b0;
          end
          if ((s2_vxrm_q == 2'd3) && !rest_zero[k]) begin
            rounded[lsb] = 1'b1;
          end

          // Saturate the most negative value squared
          if (s2_overflow_q[k]) begin
            for (int unsigned i = 0; i < (8 << w); i++) begin
              rounded[lsb+i] = i != (8 << w) - 1;
            end
          end
        end
      end
    end

    unique case (s2_pick_q)
      PICK_HIGH: result = high_half;
      PICK_ROUNDED: result = rounded;
      default: result = s2_negate_q ? ~low_half : low_half;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      result_o <= result;
      sat_o <= s2_overflow_q;
    end
  end

endmodule

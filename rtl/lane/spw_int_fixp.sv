// Fixed-point add, average, scaling shift and clip

module spw_int_fixp
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_int_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input int_op_e op_i,
    input ew_e sew_i,
    input logic narrow_i,
    input lane_word_t a_i,
    input lane_word_t a_hi_i,
    input lane_word_t b_i,
    input logic [1:0] vxrm_i,

    output logic valid_o,
    output lane_word_t result_o,
    output logic [7:0] sat_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned Bytes = LANE_WORD_BYTES;

  typedef logic [Slots-1:0] slot_mask_t;

  typedef enum logic [1:0] {
    FIXP_SATURATE,
    FIXP_AVERAGE,
    FIXP_SHIFT,
    FIXP_CLIP
  } fixp_kind_e;

  // Rounding increment of a right shift from its lsb, half bit and sticky bits
  function automatic logic round_up(input logic [1:0] vxrm, input logic lsb, input logic half,
                                    input logic rest);
    unique case (vxrm)
      2'd0: return half;
      2'd1: return half && (rest || lsb);
      2'd2: return 1'b0;
      default: return !lsb && (half || rest);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, operands, scaling shifts and rounding increments
  // ---------------------------------------------------------------------------

  ew_e compute_ew;
  fixp_kind_e kind;
  logic invert;
  logic is_signed;
  slot_mask_t sign_a;
  slot_mask_t sign_b;
  slot_mask_t low_carry;
  slot_mask_t half_sum;
  slot_mask_t next_bit;
  slot_mask_t average_round;
  lane_word_t half_a;
  lane_word_t half_b;
  lane_word_t increment;
  lane_word_t carry_row;
  lane_word_t [3:0][1:0] scaled;
  slot_mask_t [3:0][1:0] scaled_round;
  lane_word_t prep_x;
  lane_word_t prep_y;
  lane_word_t prep_x_hi;
  slot_mask_t prep_carry;
  slot_mask_t prep_carry_hi;

  always_comb begin
    compute_ew = narrow_i ? ew_e'(sew_i + 2'd1) : sew_i;
    unique case (op_i)
      INT_AADDU, INT_AADD, INT_ASUBU, INT_ASUB: kind = FIXP_AVERAGE;
      INT_SSRL, INT_SSRA: kind = FIXP_SHIFT;
      INT_NCLIPU, INT_NCLIP: kind = FIXP_CLIP;
      default: kind = FIXP_SATURATE;
    endcase
    invert = (op_i inside {INT_SSUBU, INT_SSUB, INT_ASUBU, INT_ASUB});
    is_signed = (op_i inside {INT_SADD, INT_SSUB, INT_AADD, INT_ASUB, INT_SSRA, INT_NCLIP});
  end

  // Average as (a >> 1) + (b >> 1) plus the carry of the bit below and the rounding
  // increment, which can reach 2, so the three rows go through one carry-save step here
  always_comb begin
    logic bit_a;
    logic bit_b;
    logic x;
    logic y;
    logic z;
    bit_a = 1'b0;
    bit_b = 1'b0;
    x = 1'b0;
    y = 1'b0;
    z = 1'b0;
    sign_a = element_signs(a_i, sew_i) & {Slots{is_signed}};
    sign_b = (element_signs(b_i, sew_i) & {Slots{is_signed}}) ^ {Slots{invert}};
    half_a = '0;
    half_b = '0;
    low_carry = '0;
    half_sum = '0;
    next_bit = '0;
    average_round = '0;
    increment = '0;
    carry_row = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (sew_i == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          for (int unsigned i = 0; i < (8 << w) - 1; i++) begin
            half_a[(k<<(3+w))+i] = a_i[(k<<(3+w))+i+1];
            half_b[(k<<(3+w))+i] = b_i[(k<<(3+w))+i+1] ^ invert;
          end
          half_a[((k+1)<<(3+w))-1] = sign_a[k];
          half_b[((k+1)<<(3+w))-1] = sign_b[k];
          bit_a = a_i[k<<(3+w)];
          bit_b = b_i[k<<(3+w)] ^ invert;
          low_carry[k] = (bit_a && bit_b) || (invert && (bit_a || bit_b));
          half_sum[k] = bit_a ^ bit_b ^ invert;
          next_bit[k] = half_a[k<<(3+w)] ^ half_b[k<<(3+w)] ^ low_carry[k];
          average_round[k] = round_up(vxrm_i, next_bit[k], half_sum[k], 1'b0);
          increment[k<<(3+w)] = low_carry[k] ^ average_round[k];
          increment[(k<<(3+w))+1] = low_carry[k] && average_round[k];
        end

        // Shift the carries up inside each element
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          for (int unsigned i = 1; i < (8 << w); i++) begin
            x = half_a[(k<<(3+w))+i-1];
            y = half_b[(k<<(3+w))+i-1];
            z = increment[(k<<(3+w))+i-1];
            carry_row[(k<<(3+w))+i] = (x && y) || (x && z) || (y && z);
          end
        end
      end
    end
  end

  // Scaling shifts with the half bit and sticky bits at every element width
  for (genvar w = 0; w < 4; w++) begin : g_scale
    localparam int unsigned Width = 8 << w;
    localparam int unsigned Count = LANE_WORD_W / Width;
    localparam int unsigned AmountW = 3 + w;

    always_comb begin
      lane_word_t [1:0] source;
      source = {a_hi_i, a_i};
      scaled[w] = '0;
      scaled_round[w] = '0;
      for (int unsigned part = 0; part < 2; part++) begin
        for (int unsigned k = 0; k < Count; k++) begin
          logic [Width-1:0] element;
          logic [AmountW-1:0] amount;
          logic [Width:0] extended;
          logic [Width-1:0] rest_mask;
          logic fill;
          element = source[part][k*Width+:Width];
          fill = is_signed && element[Width-1];

          // Take the amount from vs1 at SEW, so narrowing parts split the source slots
          if (w == 0 || !narrow_i) begin
            amount = b_i[k*Width+:AmountW];
          end else begin
            amount = b_i[(k+part*Count)*(Width/2)+:AmountW];
          end

          extended = {element, 1'b0};
          extended = (Width + 1)'($signed({fill, extended}) >>> amount);
          rest_mask = ~({Width{1'b1}} << amount) >> 1;
          scaled[w][part][k*Width+:Width] = extended[Width:1];
          scaled_round[w][part][k] =
              round_up(vxrm_i, extended[1], extended[0], |(element & rest_mask));
        end
      end
    end
  end

  // Adder operands of every kind
  always_comb begin
    prep_x_hi = scaled[compute_ew][1];
    prep_carry_hi = scaled_round[compute_ew][1];
    unique case (kind)
      FIXP_AVERAGE: begin
        prep_x = half_a ^ half_b ^ increment;
        prep_y = carry_row;
        prep_carry = '0;
      end
      FIXP_SHIFT, FIXP_CLIP: begin
        prep_x = scaled[compute_ew][0];
        prep_y = '0;
        prep_carry = scaled_round[compute_ew][0];
      end
      default: begin
        prep_x = a_i;
        prep_y = b_i ^ {LANE_WORD_W{invert}};
        prep_carry = {Slots{invert}};
      end
    endcase
  end

  logic s1_valid_q;
  fixp_kind_e s1_kind_q;
  ew_e s1_ew_q;
  ew_e s1_sew_q;
  logic s1_signed_q;
  logic s1_invert_q;
  lane_word_t s1_x_q;
  lane_word_t s1_y_q;
  lane_word_t s1_x_hi_q;
  slot_mask_t s1_carry_q;
  slot_mask_t s1_carry_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_kind_q <= kind;
      s1_ew_q <= compute_ew;
      s1_sew_q <= sew_i;
      s1_signed_q <= is_signed;
      s1_invert_q <= invert;
      s1_x_q <= prep_x;
      s1_y_q <= prep_y;
      s1_x_hi_q <= prep_x_hi;
      s1_carry_q <= prep_carry;
      s1_carry_hi_q <= prep_carry_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, add, saturate and clip
  // ---------------------------------------------------------------------------

  logic [Bytes-1:0] starts;
  lane_word_t sum;
  lane_word_t sum_hi;
  logic [Bytes-1:0] sum_carry;
  slot_mask_t carry_out;
  slot_mask_t overflow;
  lane_word_t saturated;
  lane_word_t clipped;
  slot_mask_t clip_sat;
  lane_word_t result;
  slot_mask_t sat;

  assign starts = element_starts(s1_ew_q);

  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_adder (
      .x_i       (s1_x_q),
      .y_i       (s1_y_q),
      .boundary_i(starts),
      .carry_i   (slot_bytes(s1_carry_q, s1_ew_q)),
      .sum_o     (sum),
      .carry_o   (sum_carry)
  );

  // verilator lint_off PINCONNECTEMPTY
  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_adder_hi (
      .x_i       (s1_x_hi_q),
      .y_i       ('0),
      .boundary_i(starts),
      .carry_i   (slot_bytes(s1_carry_hi_q, s1_ew_q)),
      .sum_o     (sum_hi),
      .carry_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Saturating add and subtract
  always_comb begin
    slot_mask_t sign_x;
    slot_mask_t sign_y;
    slot_mask_t sign_sum;
    carry_out = element_carries(sum_carry, s1_ew_q);
    sign_x = element_signs(s1_x_q, s1_ew_q);
    sign_y = element_signs(s1_y_q, s1_ew_q);
    sign_sum = element_signs(sum, s1_ew_q);
    if (s1_signed_q) begin
      overflow = ~(sign_x ^ sign_y) & (sign_sum ^ sign_x);
    end else if (s1_invert_q) begin
      overflow = ~carry_out;
    end else begin
      overflow = carry_out;
    end
    overflow &= ~({Slots{1'b1}} << (Slots >> s1_ew_q));
    saturated = sum;
    for (int unsigned w = 0; w < 4; w++) begin
      if (s1_ew_q == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          if (overflow[k]) begin
            for (int unsigned i = 0; i < (8 << w); i++) begin
              if (s1_signed_q) begin
                saturated[(k<<(3+w))+i] = (i == (8 << w) - 1) ^ !sign_x[k];
              end else begin
                saturated[(k<<(3+w))+i] = !s1_invert_q;
              end
            end
          end
        end
      end
    end
  end

  // Clip the rounded wide elements to SEW and pack both source words
  always_comb begin
    lane_word_t [1:0] wide;
    int unsigned part;
    int unsigned base;
    logic upper_zero;
    logic upper_ones;
    logic sign;
    logic fits;
    wide = {sum_hi, sum};
    part = 0;
    base = 0;
    upper_zero = 1'b0;
    upper_ones = 1'b0;
    sign = 1'b0;
    fits = 1'b0;
    clipped = '0;
    clip_sat = '0;
    for (int unsigned w = 0; w < 3; w++) begin
      if (s1_sew_q == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          part = k >> (2 - w);
          base = (k & ((4 >> w) - 1)) << (4 + w);
          upper_zero = 1'b1;
          upper_ones = 1'b1;
          for (int unsigned i = 0; i < (8 << w); i++) begin
            upper_zero = upper_zero && !wide[part][base+(8<<w)+i];
            upper_ones = upper_ones && wide[part][base+(8<<w)+i];
          end
          sign = wide[part][base+(16<<w)-1];
          if (s1_signed_q) begin
            fits = wide[part][base+(8<<w)-1] ? upper_ones : upper_zero;
          end else begin
            fits = upper_zero;
          end
          clip_sat[k] = !fits;
          for (int unsigned i = 0; i < (8 << w); i++) begin
            if (fits) begin
              clipped[(k<<(3+w))+i] = wide[part][base+i];
            end else if (s1_signed_q) begin
              clipped[(k<<(3+w))+i] = (i == (8 << w) - 1) ^ !sign;
            end else begin
              clipped[(k<<(3+w))+i] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    unique case (s1_kind_q)
      FIXP_SATURATE: begin
        result = saturated;
        sat = overflow;
      end
      FIXP_CLIP: begin
        result = clipped;
        sat = clip_sat;
      end
      default: begin
        result = sum;
        sat = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      result_o <= result;
      sat_o <= sat;
    end
  end

endmodule

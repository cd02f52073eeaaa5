// Packed iterative integer divider

module spw_int_div
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_int_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    output logic ready_o,
    input int_op_e op_i,
    input ew_e sew_i,
    input lane_word_t a_i,
    input lane_word_t b_i,

    output logic valid_o,
    output lane_word_t result_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned Bytes = LANE_WORD_BYTES;
  localparam int unsigned CountW = 5;

  typedef logic [Slots-1:0] slot_mask_t;
  typedef logic [Slots-1:0][1:0] slot_pair_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_ITERATE,
    DIV_FINISH
  } div_state_e;

  // Bit i of every element, counted from the top
  function automatic slot_mask_t element_bit(input lane_word_t source, input ew_e ew,
                                             input int unsigned from_top);
    slot_mask_t result;
    result = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          result[k] = source[((k+1)<<(3+w))-1-from_top];
        end
      end
    end
    return result;
  endfunction

  // Shift every element left by two and fill its low bits
  function automatic lane_word_t shift_in(input lane_word_t source, input slot_pair_t fill,
                                          input ew_e ew);
    lane_word_t result;
    result = source << 2;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          result[k<<(3+w)] = fill[k][0];
          result[(k<<(3+w))+1] = fill[k][1];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Acceptance, operand magnitudes
  // ---------------------------------------------------------------------------

  div_state_e state_q;
  count_t count_q;
  logic first_q;
  ew_e ew_q;
  logic remainder_q;
  slot_mask_t negate_quotient_q;
  slot_mask_t negate_remainder_q;
  slot_mask_t divisor_zero_q;
  slot_mask_t divisor_one_q;
  lane_word_t quotient_q;
  lane_word_t partial_q;
  lane_word_t divisor_q;
  lane_word_t triple_q;
  slot_pair_t triple_top_q;

  logic accept;
  logic is_signed;
  logic [Bytes-1:0] starts;
  slot_mask_t dividend_negative;
  slot_mask_t divisor_negative;
  slot_mask_t divisor_zero;
  slot_mask_t divisor_one;
  lane_word_t dividend_negated;
  lane_word_t divisor_negated;
  lane_word_t dividend_magnitude;
  lane_word_t divisor_magnitude;

  assign ready_o = (state_q == DIV_IDLE);
  assign accept  = valid_i && ready_o;

  always_comb begin
    logic upper_zero;
    logic upper_ones;
    upper_zero = 1'b0;
    upper_ones = 1'b0;
    is_signed = (op_i == INT_DIV) || (op_i == INT_REM);
    starts = element_starts(sew_i);
    dividend_negative = element_bit(a_i, sew_i, 0) & {Slots{is_signed}};
    divisor_negative = element_bit(b_i, sew_i, 0) & {Slots{is_signed}};

    // Find zero and unit divisors, a unit magnitude is 1 or, when signed, -1
    divisor_zero = '0;
    divisor_one = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (sew_i == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          upper_zero = 1'b1;
          upper_ones = 1'b1;
          for (int unsigned i = 1; i < (8 << w); i++) begin
            upper_zero = upper_zero && !b_i[(k<<(3+w))+i];
            upper_ones = upper_ones && b_i[(k<<(3+w))+i];
          end
          divisor_zero[k] = upper_zero && !b_i[k<<(3+w)];
          divisor_one[k]  = b_i[k<<(3+w)] && (upper_zero || (upper_ones && is_signed));
        end
      end
    end
  end

  // Negate both operands, the magnitudes pick the negated elements
  // verilator lint_off PINCONNECTEMPTY
  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_negate_dividend (
      .x_i       (~a_i),
      .y_i       ('0),
      .boundary_i(starts),
      .carry_i   ('1),
      .sum_o     (dividend_negated),
      .carry_o   ()
  );

  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_negate_divisor (
      .x_i       (~b_i),
      .y_i       ('0),
      .boundary_i(starts),
      .carry_i   ('1),
      .sum_o     (divisor_negated),
      .carry_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign dividend_magnitude = (dividend_negated & slot_bits(
      dividend_negative, sew_i
  )) | (a_i & ~slot_bits(
      dividend_negative, sew_i
  ));
  assign divisor_magnitude = (divisor_negated & slot_bits(
      divisor_negative, sew_i
  )) | (b_i & ~slot_bits(
      divisor_negative, sew_i
  ));

  // ---------------------------------------------------------------------------
  // Radix-4 restoring iteration, two quotient bits per cycle
  // ---------------------------------------------------------------------------

  logic [Bytes-1:0] iterate_starts;
  slot_pair_t dividend_top;
  slot_pair_t partial_top;
  slot_mask_t divisor_msb;
  lane_word_t shifted;
  lane_word_t double;
  lane_word_t [2:0] difference;
  logic [2:0][Bytes-1:0] difference_carry;
  slot_mask_t [2:0] fits;
  slot_pair_t digit;
  lane_word_t partial_next;
  lane_word_t triple;
  logic [Bytes-1:0] triple_carry;
  slot_pair_t triple_top;

  always_comb begin
    slot_mask_t dividend_msb;
    slot_mask_t dividend_next;
    slot_mask_t partial_msb;
    slot_mask_t partial_next_msb;
    iterate_starts = element_starts(ew_q);
    dividend_msb = element_bit(quotient_q, ew_q, 0);
    dividend_next = element_bit(quotient_q, ew_q, 1);
    partial_msb = element_bit(partial_q, ew_q, 0);
    partial_next_msb = element_bit(partial_q, ew_q, 1);
    for (int unsigned k = 0; k < Slots; k++) begin
      dividend_top[k] = {dividend_msb[k], dividend_next[k]};
      partial_top[k]  = {partial_msb[k], partial_next_msb[k]};
    end
    divisor_msb = element_bit(divisor_q, ew_q, 0);
    shifted = shift_in(partial_q, dividend_top, ew_q);

    // Double the divisor inside each element
    double = divisor_q << 1;
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew_q == ew_e'(w)) begin
        for (int unsigned k = 0; k < (Slots >> w); k++) begin
          double[k<<(3+w)] = 1'b0;
        end
      end
    end
  end

  // Subtract d, 2d and 3d from the shifted remainder in parallel
  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_minus_single (
      .x_i       (shifted),
      .y_i       (~divisor_q),
      .boundary_i(iterate_starts),
      .carry_i   ('1),
      .sum_o     (difference[0]),
      .carry_o   (difference_carry[0])
  );

  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_minus_double (
      .x_i       (shifted),
      .y_i       (~double),
      .boundary_i(iterate_starts),
      .carry_i   ('1),
      .sum_o     (difference[1]),
      .carry_o   (difference_carry[1])
  );

  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_minus_triple (
      .x_i       (shifted),
      .y_i       (~triple_q),
      .boundary_i(iterate_starts),
      .carry_i   ('1),
      .sum_o     (difference[2]),
      .carry_o   (difference_carry[2])
  );

  // The shifted remainder has two bits above the element, so a multiple fits when the top
  // bits are larger, or equal with no borrow out of the element
  always_comb begin
    slot_mask_t [2:0] carry;
    for (int unsigned m = 0; m < 3; m++) begin
      carry[m] = element_carries(difference_carry[m], ew_q);
    end
    for (int unsigned k = 0; k < Slots; k++) begin
      logic [1:0] double_top;
      double_top = {1'b0, divisor_msb[k]};
      fits[0][k] = (partial_top[k] != 2'd0) || carry[0][k];
      fits[1][k] = (partial_top[k] > double_top) || ((partial_top[k] == double_top) && carry[1][k]);
      fits[2][k] = (partial_top[k] > triple_top_q[k])
          || ((partial_top[k] == triple_top_q[k]) && carry[2][k]);
    end

    // The first step runs before 3d is ready, and only a divisor of 0 or 1 can take 3 there
    if (first_q) begin
      for (int unsigned k = 0; k < Slots; k++) begin
        fits[2][k] = divisor_zero_q[k] || (divisor_one_q[k] && (dividend_top[k] == 2'd3));
      end
    end

    partial_next = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      digit[k] = fits[2][k] ? 2'd3 : fits[1][k] ? 2'd2 : fits[0][k] ? 2'd1 : 2'd0;
    end
    for (int unsigned w = 0; w < 4; w++) begin
      if (ew_q == ew_e'(w)) begin
        for (int unsigned p = 0; p < LANE_WORD_W; p++) begin
          unique case (digit[p>>(3+w)])
            2'd3: begin
              partial_next[p] = first_q ? (divisor_zero_q[p>>(3+w)] && shifted[p])
                  : difference[2][p];
            end
            2'd2: partial_next[p] = difference[1][p];
            2'd1: partial_next[p] = difference[0][p];
            default: partial_next[p] = shifted[p];
          endcase
        end
      end
    end
  end

  // Form 3d during the first step
  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_triple (
      .x_i       (divisor_q),
      .y_i       (double),
      .boundary_i(iterate_starts),
      .carry_i   ('0),
      .sum_o     (triple),
      .carry_o   (triple_carry)
  );

  always_comb begin
    slot_mask_t carry;
    carry = element_carries(triple_carry, ew_q);
    for (int unsigned k = 0; k < Slots; k++) begin
      triple_top[k] = {1'b0, divisor_msb[k]} + {1'b0, carry[k]};
    end
  end

  // ---------------------------------------------------------------------------
  // Sign fix-up
  // ---------------------------------------------------------------------------

  lane_word_t quotient_negated;
  lane_word_t partial_negated;
  lane_word_t result;

  // verilator lint_off PINCONNECTEMPTY
  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_negate_quotient (
      .x_i       (~quotient_q),
      .y_i       ('0),
      .boundary_i(iterate_starts),
      .carry_i   ('1),
      .sum_o     (quotient_negated),
      .carry_o   ()
  );

  spw_int_seg_adder #(
      .Bytes(Bytes)
  ) u_negate_partial (
      .x_i       (~partial_q),
      .y_i       ('0),
      .boundary_i(iterate_starts),
      .carry_i   ('1),
      .sum_o     (partial_negated),
      .carry_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    if (remainder_q) begin
      result = (partial_negated & slot_bits(negate_remainder_q, ew_q)) |
          (partial_q & ~slot_bits(negate_remainder_q, ew_q));
    end else begin
      result = (quotient_negated & slot_bits(negate_quotient_q, ew_q)) |
          (quotient_q & ~slot_bits(negate_quotient_q, ew_q));
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      count_q <= '0;
      first_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_o <= 1'b0;
      unique case (state_q)
        DIV_IDLE: begin
          if (accept) begin
            state_q <= DIV_ITERATE;
            count_q <= count_t'((4 << sew_i) - 1);
            first_q <= 1'b1;
          end
        end
        DIV_ITERATE: begin
          first_q <= 1'b0;
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= DIV_FINISH;
          end
        end
        default: begin
          state_q <= DIV_IDLE;
          valid_o <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ew_q <= sew_i;
      remainder_q <= (op_i == INT_REMU) || (op_i == INT_REM);
      negate_quotient_q <= (dividend_negative ^ divisor_negative) & ~divisor_zero;
      negate_remainder_q <= dividend_negative;
      divisor_zero_q <= divisor_zero;
      divisor_one_q <= divisor_one;
      quotient_q <= dividend_magnitude;
      partial_q <= '0;
      divisor_q <= divisor_magnitude;
    end else if (state_q == DIV_ITERATE) begin
      quotient_q <= shift_in(quotient_q, digit, ew_q);
      partial_q  <= partial_next;
    end
    if (state_q == DIV_ITERATE) begin
      triple_q <= triple;
      triple_top_q <= triple_top;
    end
    if (state_q == DIV_FINISH) begin
      result_o <= result;
    end
  end

`ifndef SYNTHESIS
  // Track the latency of the divide in flight
  int unsigned age_q;
  int unsigned latency_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      age_q <= 0;
      latency_q <= 0;
    end else if (accept) begin
      busy_q <= 1'b1;
      age_q <= 1;
      latency_q <= int_latency(uop_code_t'(op_i), sew_i);
    end else if (busy_q) begin
      age_q <= age_q + 1;
      if (valid_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  valid_at_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> busy_q && age_q == latency_q);

  no_result_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && age_q < latency_q |-> !valid_o);

  ready_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q || valid_o |-> ready_o);

  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> op_i inside {INT_DIVU, INT_DIV, INT_REMU, INT_REM});
`endif

endmodule

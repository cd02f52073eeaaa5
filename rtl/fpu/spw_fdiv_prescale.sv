// Divisor prescaling and root seed

module spw_fdiv_prescale #(
    parameter  int unsigned Precision = 53,
    parameter  int unsigned FracW     = 61,
    localparam int unsigned ResidualW = FracW + 3,
    localparam int unsigned RootW     = FracW + 2
) (
    input  logic                 sqrt_i,
    input  logic                 odd_exponent_i,
    input  logic [Precision-1:0] dividend_i,
    input  logic [Precision-1:0] divisor_i,
    output logic [ResidualW-1:0] residual_o,
    output logic [ResidualW-1:0] divisor_o,
    output logic [    RootW-1:0] root_o,
    output logic [    RootW-1:0] root_minus_o,
    output logic                 quotient_low_o
);

  typedef struct packed {
    logic [2:0] shift;
    logic       negate;
    logic       present;
  } scale_term_t;

  localparam int unsigned Terms = 3;

  logic [3:0] scale_index;
  scale_term_t [Terms-1:0] scale_terms;
  logic [ResidualW-1:0] dividend_fixed;
  logic [ResidualW-1:0] divisor_fixed;
  logic [Terms-1:0][ResidualW-1:0] divisor_terms;
  logic [Terms-1:0][ResidualW-1:0] residual_terms;
  logic [1:0] corrections;

  // Place both significands at FracW fraction bits
  assign dividend_fixed = ResidualW'(dividend_i) << (FracW - Precision + 1);
  assign divisor_fixed  = ResidualW'(divisor_i) << (FracW - Precision + 1);

  // Look up the scale factor from four divisor bits, as up to three signed powers of two.
  // Every factor keeps the scaled divisor within 0.038 of one, which the digit selection needs.
  function automatic scale_term_t term(input logic [2:0] shift, input logic negate);
    return '{shift: shift, negate: negate, present: 1'b1};
  endfunction

  localparam scale_term_t None = '{shift: 3'd0, negate: 1'b0, present: 1'b0};

  assign scale_index = divisor_i[Precision-2-:4];

  always_comb begin
    unique case (scale_index)
      4'd0: scale_terms = {None, term(5, 1'b1), term(0, 1'b0)};
      4'd1: scale_terms = {term(5, 1'b0), term(3, 1'b1), term(0, 1'b0)};
      4'd2: scale_terms = {term(7, 1'b1), term(3, 1'b1), term(0, 1'b0)};
      4'd3: scale_terms = {term(4, 1'b1), term(3, 1'b1), term(0, 1'b0)};
      4'd4: scale_terms = {term(5, 1'b0), term(2, 1'b0), term(1, 1'b0)};
      4'd5: scale_terms = {term(7, 1'b1), term(2, 1'b0), term(1, 1'b0)};
      4'd6: scale_terms = {term(5, 1'b1), term(2, 1'b1), term(0, 1'b0)};
      4'd7: scale_terms = {term(4, 1'b1), term(2, 1'b1), term(0, 1'b0)};
      4'd8: scale_terms = {term(5, 1'b0), term(3, 1'b0), term(1, 1'b0)};
      4'd9: scale_terms = {None, term(3, 1'b0), term(1, 1'b0)};
      4'd10: scale_terms = {term(6, 1'b1), term(3, 1'b0), term(1, 1'b0)};
      4'd11: scale_terms = {term(6, 1'b0), term(4, 1'b0), term(1, 1'b0)};
      4'd12: scale_terms = {None, term(4, 1'b0), term(1, 1'b0)};
      4'd13: scale_terms = {term(7, 1'b0), term(5, 1'b0), term(1, 1'b0)};
      4'd14: scale_terms = {term(7, 1'b0), term(6, 1'b0), term(1, 1'b0)};
      default: scale_terms = {None, term(7, 1'b0), term(1, 1'b0)};
    endcase
  end

  // Pick the root seed from six bits of the radicand
  logic [ResidualW-1:0] radicand_fixed;
  logic [5:0] seed_index;
  logic [4:0] seed;
  logic [8:0] seed_square;

  assign radicand_fixed = odd_exponent_i ? (dividend_fixed >> 1) : (dividend_fixed >> 2);
  assign seed_index = radicand_fixed[FracW-1-:6];

  always_comb begin
    if (seed_index < 6'd18) begin
      seed = 5'd8;
    end else if (seed_index < 6'd23) begin
      seed = 5'd9;
    end else if (seed_index < 6'd28) begin
      seed = 5'd10;
    end else if (seed_index < 6'd33) begin
      seed = 5'd11;
    end else if (seed_index < 6'd39) begin
      seed = 5'd12;
    end else if (seed_index < 6'd46) begin
      seed = 5'd13;
    end else if (seed_index < 6'd53) begin
      seed = 5'd14;
    end else if (seed_index < 6'd60) begin
      seed = 5'd15;
    end else begin
      seed = 5'd16;
    end
  end

  assign seed_square = 9'(seed * seed);

  // Form the addends, inverting the negative ones
  always_comb begin
    corrections = '0;
    for (int unsigned index = 0; index < Terms; index++) begin
      divisor_terms[index]  = '0;
      residual_terms[index] = '0;
      if (scale_terms[index].present) begin
        divisor_terms[index]  = divisor_fixed >> scale_terms[index].shift;
        residual_terms[index] = dividend_fixed >> (4'(scale_terms[index].shift) + 4'd2);
        if (scale_terms[index].negate) begin
          divisor_terms[index]  = ~divisor_terms[index];
          residual_terms[index] = ~residual_terms[index];
        end
      end
    end
    for (int unsigned index = 0; index < Terms; index++) begin
      if (scale_terms[index].negate) begin
        corrections = {corrections[0], 1'b1};
      end
    end

    // Start the root recurrence at 8 (x - seed^2), after two digits
    if (sqrt_i) begin
      residual_terms[0] = radicand_fixed << 3;
      residual_terms[1] = ~(ResidualW'(seed_square) << (FracW - 5));
      residual_terms[2] = '0;
    end
  end

  // Reduce the three terms to two, with the first correction in the free carry bit
  logic [ResidualW-1:0] divisor_sum;
  logic [ResidualW-1:0] divisor_carry;
  logic [ResidualW-1:0] residual_sum;
  logic [ResidualW-1:0] residual_carry;
  logic residual_correct_low;
  logic residual_correct_carry;

  assign residual_correct_low = sqrt_i || corrections[0];
  assign residual_correct_carry = !sqrt_i && corrections[1];

  assign divisor_sum = divisor_terms[0] ^ divisor_terms[1] ^ divisor_terms[2];
  assign divisor_carry = (((divisor_terms[0] & divisor_terms[1]) |
      (divisor_terms[0] & divisor_terms[2]) | (divisor_terms[1] & divisor_terms[2])) << 1) |
      ResidualW'(corrections[0]);
  assign residual_sum = residual_terms[0] ^ residual_terms[1] ^ residual_terms[2];
  assign residual_carry = (((residual_terms[0] & residual_terms[1]) |
      (residual_terms[0] & residual_terms[2]) | (residual_terms[1] & residual_terms[2])) << 1) |
      ResidualW'(residual_correct_low);

  // Add up
  logic unused_carries;
  logic divisor_carry_out;
  logic residual_carry_out;

  spw_fdiv_adder #(
      .Width(ResidualW)
  ) u_divisor_adder (
      .a_i(divisor_sum),
      .b_i(divisor_carry),
      .carry_i(corrections[1]),
      .sum_o(divisor_o),
      .carry_o(divisor_carry_out)
  );

  spw_fdiv_adder #(
      .Width(ResidualW)
  ) u_residual_adder (
      .a_i(residual_sum),
      .b_i(residual_carry),
      .carry_i(residual_correct_carry),
      .sum_o(residual_o),
      .carry_o(residual_carry_out)
  );

  // Compare the significands for the quotient exponent
  logic [Precision-1:0] difference;
  logic no_borrow;

  spw_fdiv_adder #(
      .Width(Precision)
  ) u_compare (
      .a_i(dividend_i),
      .b_i(~divisor_i),
      .carry_i(1'b1),
      .sum_o(difference),
      .carry_o(no_borrow)
  );

  assign quotient_low_o = !no_borrow;
  assign unused_carries = ^{divisor_carry_out, residual_carry_out, difference};

  // Seed the root digits, or clear them for a quotient
  assign root_o = sqrt_i ? (RootW'(seed) << (FracW - 4)) : '0;
  assign root_minus_o = sqrt_i ? (RootW'(seed - 5'd1) << (FracW - 4)) : {2'b11, FracW'(0)};

endmodule

// One radix-4 recurrence step

module spw_fdiv_step #(
    parameter  int unsigned FracW     = 61,
    localparam int unsigned ResidualW = FracW + 3,
    localparam int unsigned RootW     = FracW + 2
) (
    input  logic                 sqrt_i,
    input  logic [ResidualW-1:0] sum_i,
    input  logic [ResidualW-1:0] carry_i,
    input  logic [ResidualW-1:0] divisor_i,
    input  logic [    RootW-1:0] root_i,
    input  logic [    RootW-1:0] root_minus_i,
    input  logic [    RootW-1:0] position_i,
    output logic [ResidualW-1:0] sum_o,
    output logic [ResidualW-1:0] carry_o,
    output logic [    RootW-1:0] root_o,
    output logic [    RootW-1:0] root_minus_o
);

  // Estimate 4w from three integer and five fraction bits of each residual half
  logic signed [7:0] estimate;
  logic [4:0] row;
  logic plus_two;
  logic plus_one;
  logic minus_one;
  logic minus_two;

  assign estimate = signed'(sum_i[ResidualW-3-:8] + carry_i[ResidualW-3-:8]);
  assign row = sqrt_i ? root_i[FracW-:5] : 5'd16;

  spw_fdiv_digit u_digit (
      .estimate_i (estimate),
      .row_i      (row),
      .plus_two_o (plus_two),
      .plus_one_o (plus_one),
      .minus_one_o(minus_one),
      .minus_two_o(minus_two)
  );

  // Form the subtrahend. The root terms append the new digit below the partial root, which
  // has zeros there, so an OR replaces the add.
  logic [RootW-1:0] half_position;
  logic [ResidualW-1:0] root_wide;
  logic [ResidualW-1:0] root_minus_wide;
  logic [ResidualW-1:0] position_wide;
  logic [ResidualW-1:0] half_wide;
  logic [ResidualW-1:0] subtrahend;
  logic invert;

  assign half_position = position_i >> 1;
  assign root_wide = ResidualW'(signed'(root_i));
  assign root_minus_wide = ResidualW'(signed'(root_minus_i));
  assign position_wide = ResidualW'(position_i);
  assign half_wide = ResidualW'(half_position);
  assign invert = plus_one || plus_two;

  always_comb begin
    subtrahend = '0;
    if (sqrt_i) begin
      if (plus_one) begin
        subtrahend = root_wide | half_wide;
      end else if (plus_two) begin
        subtrahend = (root_wide << 1) | (position_wide << 1);
      end else if (minus_one) begin
        subtrahend = root_minus_wide | position_wide | (position_wide << 1) | half_wide;
      end else if (minus_two) begin
        subtrahend = (root_minus_wide << 1) | (position_wide << 1) | (position_wide << 2);
      end
    end else if (plus_one || minus_one) begin
      subtrahend = divisor_i;
    end else if (plus_two || minus_two) begin
      subtrahend = divisor_i << 1;
    end
    if (invert) begin
      subtrahend = ~subtrahend;
    end
  end

  // Add 4w and the subtrahend in carry-save form, with the negation's one in the free carry bit
  logic [ResidualW-1:0] shifted_sum;
  logic [ResidualW-1:0] shifted_carry;

  assign shifted_sum = sum_i << 2;
  assign shifted_carry = (carry_i << 2) | ResidualW'(invert);
  assign sum_o = shifted_sum ^ shifted_carry ^ subtrahend;
  assign carry_o = ((shifted_sum & shifted_carry) | (shifted_sum & subtrahend) |
                    (shifted_carry & subtrahend)) << 1;

  // Convert the digits on the fly
  logic [RootW-1:0] two_position;
  logic [RootW-1:0] three_position;

  assign two_position   = position_i << 1;
  assign three_position = position_i | two_position;

  always_comb begin
    if (plus_two) begin
      root_o = root_i | two_position;
      root_minus_o = root_i | position_i;
    end else if (plus_one) begin
      root_o = root_i | position_i;
      root_minus_o = root_i;
    end else if (minus_one) begin
      root_o = root_minus_i | three_position;
      root_minus_o = root_minus_i | two_position;
    end else if (minus_two) begin
      root_o = root_minus_i | two_position;
      root_minus_o = root_minus_i | position_i;
    end else begin
      root_o = root_i;
      root_minus_o = root_minus_i | three_position;
    end
  end

endmodule

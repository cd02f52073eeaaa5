// Radix-4 digit selection

module spw_fdiv_digit (
    input  logic signed [7:0] estimate_i,
    input  logic        [4:0] row_i,
    output logic              plus_two_o,
    output logic              plus_one_o,
    output logic              minus_one_o,
    output logic              minus_two_o
);

  typedef struct packed {
    logic signed [7:0] minus_one;
    logic signed [7:0] zero;
    logic signed [7:0] one;
    logic signed [7:0] two;
  } limits_t;

  limits_t limits;

  // Look up the thresholds, in units of 1/32, for a partial root in [row/16, (row+1)/16).
  // Row 16 also serves the prescaled divisor and is plain rounding at 0.5 and 1.5.
  always_comb begin
    unique case (row_i)
      5'd7: limits = '{-8'sd23, -8'sd8, 8'sd7, 8'sd22};
      5'd8: limits = '{-8'sd25, -8'sd8, 8'sd8, 8'sd25};
      5'd9: limits = '{-8'sd28, -8'sd9, 8'sd9, 8'sd29};
      5'd10: limits = '{-8'sd31, -8'sd11, 8'sd10, 8'sd31};
      5'd11: limits = '{-8'sd34, -8'sd11, 8'sd11, 8'sd34};
      5'd12: limits = '{-8'sd37, -8'sd12, 8'sd12, 8'sd38};
      5'd13: limits = '{-8'sd40, -8'sd14, 8'sd13, 8'sd40};
      5'd14: limits = '{-8'sd43, -8'sd14, 8'sd14, 8'sd43};
      5'd15: limits = '{-8'sd46, -8'sd15, 8'sd15, 8'sd47};
      default: limits = '{-8'sd48, -8'sd16, 8'sd16, 8'sd48};
    endcase
  end

  // Compare the estimate against every threshold
  logic at_two;
  logic at_one;
  logic at_zero;
  logic at_minus_one;

  assign at_two = estimate_i >= limits.two;
  assign at_one = estimate_i >= limits.one;
  assign at_zero = estimate_i >= limits.zero;
  assign at_minus_one = estimate_i >= limits.minus_one;

  assign plus_two_o = at_two;
  assign plus_one_o = at_one && !at_two;
  assign minus_one_o = at_minus_one && !at_zero;
  assign minus_two_o = !at_minus_one;

endmodule

// Divider carry-propagate adder

module spw_fdiv_adder #(
    parameter int unsigned Width = 64
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o,
    output logic             carry_o
);

  localparam int unsigned Levels = $clog2(Width);

  // Build the carries with a Sklansky prefix tree. The + operator maps to a ripple chain here,
  // which misses the clock at 64 bits.
  logic [Levels:0][Width-1:0] generate_bits;
  logic [Levels:0][Width-1:0] propagate_bits;
  logic [Width-1:0] half_sum;

  assign half_sum = a_i ^ b_i;
  assign generate_bits[0] = (a_i & b_i) | Width'(half_sum[0] & carry_i);
  assign propagate_bits[0] = half_sum;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar index = 0; index < Width; index++) begin : gen_bit
      localparam int unsigned Source = ((index >> level) << level) - 1;
      if ((index >> level) % 2 == 1) begin : gen_merge
        assign generate_bits[level+1][index] = generate_bits[level][index] ||
            (propagate_bits[level][index] && generate_bits[level][Source]);
        assign propagate_bits[level+1][index] = propagate_bits[level][index] &&
            propagate_bits[level][Source];
      end else begin : gen_pass
        assign generate_bits[level+1][index]  = generate_bits[level][index];
        assign propagate_bits[level+1][index] = propagate_bits[level][index];
      end
    end
  end

  assign sum_o   = half_sum ^ {generate_bits[Levels][Width-2:0], carry_i};
  assign carry_o = generate_bits[Levels][Width-1];

  // Drop the last level of group propagates
  logic unused_propagate;
  assign unused_propagate = ^propagate_bits[Levels];

endmodule

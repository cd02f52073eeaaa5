// Parallel-prefix adder

module spw_fma_adder #(
    parameter int unsigned Width = 64
) (
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i,
    input logic carry_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(Width);

  // Kogge-Stone carry tree. Written out rather than left to the + operator, because the mapper
  // otherwise folds wide adders into ripple chains that miss the clock.
  logic [Width-1:0] generate_bits [Levels+1];
  logic [Width-1:0] propagate_bits[Levels+1];
  logic [Width-1:0] half_sum;
  logic [Width-1:0] carries;

  // Fold the carry-in into the generate of bit 0
  assign half_sum = a_i ^ b_i;
  assign generate_bits[0] = (a_i & b_i) | {{(Width - 1) {1'b0}}, half_sum[0] & carry_i};
  assign propagate_bits[0] = half_sum;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned Span = 1 << level;
    for (genvar index = 0; index < Width; index++) begin : gen_bit
      if (index >= Span) begin : gen_merge
        assign generate_bits[level+1][index] = generate_bits[level][index] ||
            (propagate_bits[level][index] && generate_bits[level][index-Span]);
        assign propagate_bits[level+1][index] = propagate_bits[level][index] &&
            propagate_bits[level][index-Span];
      end else begin : gen_pass
        assign generate_bits[level+1][index]  = generate_bits[level][index];
        assign propagate_bits[level+1][index] = propagate_bits[level][index];
      end
    end
  end

  assign carries = {generate_bits[Levels][Width-2:0], carry_i};
  assign sum_o   = half_sum ^ carries;

  // Drop the last group propagates and the carry out
  logic unused_prefix;
  assign unused_prefix = ^{propagate_bits[Levels], generate_bits[Levels][Width-1]};

endmodule

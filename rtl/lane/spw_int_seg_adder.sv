// Segmented integer adder

module spw_int_seg_adder #(
    parameter int unsigned Bytes = 8
) (
    input  logic [8*Bytes-1:0] x_i,
    input  logic [8*Bytes-1:0] y_i,
    input  logic [  Bytes-1:0] boundary_i,
    input  logic [  Bytes-1:0] carry_i,
    output logic [8*Bytes-1:0] sum_o,
    output logic [  Bytes-1:0] carry_o
);

  localparam int unsigned Width = 9 * Bytes;
  localparam int unsigned Levels = $clog2(Width);

  logic [Width-1:0] split_x;
  logic [Width-1:0] split_y;
  logic [Width-1:0] generate_tree [Levels+1];
  logic [Width-1:0] propagate_tree[Levels+1];
  logic [  Width:0] split_sum;

  // Put a spacer bit below each byte, which injects the carry at an element start and
  // passes the carry of the byte below on inside an element
  always_comb begin
    for (int unsigned j = 0; j < Bytes; j++) begin
      split_x[9*j+:9] = {x_i[8*j+:8], boundary_i[j] ? carry_i[j] : 1'b1};
      split_y[9*j+:9] = {y_i[8*j+:8], boundary_i[j] && carry_i[j]};
    end
  end

  // Add with a Kogge-Stone prefix
  assign generate_tree[0]  = split_x & split_y;
  assign propagate_tree[0] = split_x ^ split_y;

  for (genvar level = 0; level < Levels; level++) begin : g_prefix
    localparam int unsigned Span = 1 << level;
    assign generate_tree[level+1] = generate_tree[level]
        | (propagate_tree[level] & (generate_tree[level] << Span));
    assign propagate_tree[level+1] = propagate_tree[level]
        & ((propagate_tree[level] << Span) | ~({Width{1'b1}} << Span));
  end

  // Drop the spacers
  always_comb begin
    split_sum = {
      generate_tree[Levels][Width-1], propagate_tree[0] ^ {generate_tree[Levels][Width-2:0], 1'b0}
    };
    for (int unsigned j = 0; j < Bytes; j++) begin
      sum_o[8*j+:8] = split_sum[9*j+1+:8];
      carry_o[j] = split_sum[9*(j+1)];
    end
  end

endmodule

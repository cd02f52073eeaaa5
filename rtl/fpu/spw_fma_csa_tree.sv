// Carry-save reduction tree

module spw_fma_csa_tree #(
    parameter int unsigned Width   = 112,
    parameter int unsigned InRows  = 28,
    parameter int unsigned OutRows = 2
) (
    input logic [InRows-1:0][Width-1:0] rows_i,
    input logic [Width-1:0] carry_kill_i,
    output logic [OutRows-1:0][Width-1:0] rows_o
);

  function automatic int unsigned next_count(input int unsigned count);
    return count - count / 3;
  endfunction

  function automatic int unsigned level_count(input int unsigned count, input int unsigned target);
    int unsigned levels;
    int unsigned remaining;
    levels = 0;
    remaining = count;
    while (remaining > target) begin
      remaining = next_count(remaining);
      levels++;
    end
    return levels;
  endfunction

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned remaining;
    remaining = InRows;
    for (int unsigned step = 0; step < level; step++) begin
      remaining = next_count(remaining);
    end
    return remaining;
  endfunction

  localparam int unsigned Levels = level_count(InRows, OutRows);

  // Check the requested row count is reachable with full adders
  if (rows_at(Levels) != OutRows) begin : gen_bad_rows
    $error("spw_fma_csa_tree: %0d rows cannot reduce to exactly %0d", InRows, OutRows);
  end

  logic [InRows-1:0][Width-1:0] level_rows[Levels+1];

  assign level_rows[0] = rows_i;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned Count = rows_at(level);
    localparam int unsigned Groups = Count / 3;

    // Compress each group of three rows
    for (genvar group = 0; group < Groups; group++) begin : gen_group
      logic [Width-1:0] x;
      logic [Width-1:0] y;
      logic [Width-1:0] z;
      logic [Width-2:0] majority;
      assign x = level_rows[level][3*group];
      assign y = level_rows[level][3*group+1];
      assign z = level_rows[level][3*group+2];
      assign majority = (x[Width-2:0] & y[Width-2:0]) | (x[Width-2:0] & z[Width-2:0]) |
          (y[Width-2:0] & z[Width-2:0]);
      assign level_rows[level+1][2*group] = x ^ y ^ z;
      assign level_rows[level+1][2*group+1] = {majority, 1'b0} & ~carry_kill_i;
    end

    // Pass the leftover rows
    for (genvar row = 3 * Groups; row < Count; row++) begin : gen_pass
      assign level_rows[level+1][row-Groups] = level_rows[level][row];
    end

    // Tie off the rows that no longer exist
    for (genvar row = Count - Groups; row < InRows; row++) begin : gen_unused
      assign level_rows[level+1][row] = '0;
    end
  end

  assign rows_o = level_rows[Levels][OutRows-1:0];

endmodule

// Carry-save compression level

module spw_int_csa_level #(
    parameter  int unsigned Width   = 128,
    parameter  int unsigned InRows  = 3,
    localparam int unsigned OutRows = 2 * (InRows / 3) + InRows % 3
) (
    input logic [InRows-1:0][Width-1:0] rows_i,
    input logic [Width-1:0] kill_i,
    output logic [OutRows-1:0][Width-1:0] rows_o
);

  localparam int unsigned Groups = InRows / 3;

  // Compress each group of three rows, dropping carries that would enter a set kill bit
  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic [Width-1:0] x;
    logic [Width-1:0] y;
    logic [Width-1:0] z;
    assign x = rows_i[3*g];
    assign y = rows_i[3*g+1];
    assign z = rows_i[3*g+2];
    assign rows_o[2*g] = x ^ y ^ z;
    assign rows_o[2*g+1] = {((x & y) | (x & z) | (y & z)) << 1} & ~kill_i;
  end

  // Pass the leftover rows on
  for (genvar r = 0; r < InRows % 3; r++) begin : g_pass
    assign rows_o[2*Groups+r] = rows_i[3*Groups+r];
  end

endmodule

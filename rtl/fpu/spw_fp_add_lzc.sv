// Leading zero counter

module spw_fp_add_lzc #(
    parameter  int unsigned Width  = 8,
    localparam int unsigned CountW = $clog2(Width + 1)
) (
    input logic [Width-1:0] data_i,
    output logic [CountW-1:0] count_o,
    output logic zero_o
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned Size = 1 << Levels;

  logic [  Size-1:0] found[Levels+1];
  logic [Levels-1:0] count[Levels+1] [Size];

  // Pad below the data with ones so that an all-zero input counts to Width
  always_comb begin
    found[0] = '1;
    found[0][Size-1-:Width] = data_i;
    for (int level = 0; level <= Levels; level++) begin
      for (int node = 0; node < Size; node++) begin
        count[level][node] = '0;
      end
    end

    // Merge pairs of nodes, preferring the upper half
    for (int level = 0; level < Levels; level++) begin
      found[level+1] = '0;
      for (int node = 0; node < (Size >> (level + 1)); node++) begin
        found[level+1][node] = found[level][2*node+1] | found[level][2*node];
        if (found[level][2*node+1]) begin
          count[level+1][node] = count[level][2*node+1];
        end else begin
          count[level+1][node] = count[level][2*node] | Levels'(1 << level);
        end
      end
    end
  end

  assign zero_o  = ~|data_i;
  assign count_o = (zero_o && Size == Width) ? CountW'(Width) : CountW'(count[Levels][0]);

endmodule

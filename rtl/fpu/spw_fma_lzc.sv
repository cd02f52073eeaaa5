// Leading zero counter

module spw_fma_lzc #(
    parameter  int unsigned Width   = 80,
    localparam int unsigned Depth   = $clog2(Width + 1),
    localparam int unsigned PaddedW = 1 << Depth
) (
    input  logic [Width-1:0] bits_i,
    output logic [Depth-1:0] count_o
);

  // Pad below with a one so an all-zero input counts Width
  logic [PaddedW-1:0] padded;

  assign padded = PaddedW'({bits_i, 1'b1}) << (PaddedW - Width - 1);

  // Merge pairs of nodes level by level
  always_comb begin
    logic [PaddedW-1:0] found;
    logic [PaddedW-1:0][Depth-1:0] count;
    found = padded;
    count = '0;
    for (int unsigned level = 0; level < Depth; level++) begin
      for (int unsigned node = 0; node < (PaddedW >> (level + 1)); node++) begin
        if (found[2*node+1]) begin
          count[node] = count[2*node+1];
        end else begin
          count[node] = count[2*node] | Depth'(1 << level);
        end
        found[node] = found[2*node+1] || found[2*node];
      end
    end
    count_o = count[0];
  end

endmodule

// Divider leading zero count

module spw_fdiv_lzc #(
    parameter  int unsigned Width  = 53,
    localparam int unsigned CountW = $clog2(Width + 1),
    localparam int unsigned TreeW  = 1 << CountW
) (
    input  logic [ Width-1:0] bits_i,
    output logic [CountW-1:0] count_o
);

  // Fill the tree from the top, with ones below the input so that zero counts Width
  logic [TreeW-1:0] leaves;

  assign leaves = {bits_i, {(TreeW - Width) {1'b1}}};

  // Combine halves, taking the upper half whenever it holds a one
  always_comb begin
    logic [TreeW-1:0] any;
    logic [TreeW-1:0][CountW-1:0] count;
    any   = leaves;
    count = '0;
    for (int unsigned level = 0; level < CountW; level++) begin
      for (int unsigned node = 0; node < (TreeW >> (level + 1)); node++) begin
        count[node] = any[2*node+1] ? count[2*node+1] : (count[2*node] | CountW'(1 << level));
        any[node]   = any[2*node+1] || any[2*node];
      end
    end
    count_o = count[0];
  end

endmodule

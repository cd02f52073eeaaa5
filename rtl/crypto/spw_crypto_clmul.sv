// Carry-less multiplier

module spw_crypto_clmul #(
    parameter int unsigned Width = 64
) (
    input  logic [  Width-1:0] a_i,
    input  logic [  Width-1:0] b_i,
    output logic [2*Width-2:0] product_o
);

  // Sum each product bit through a balanced XOR tree
  for (genvar k = 0; k < 2 * Width - 1; k++) begin : g_bit
    logic [Width-1:0] terms;

    always_comb begin
      terms = '0;
      for (int i = 0; i < Width; i++) begin
        if (k >= i && k - i < Width) begin
          terms[i] = a_i[i] & b_i[k-i];
        end
      end
    end

    assign product_o[k] = ^terms;
  end

endmodule

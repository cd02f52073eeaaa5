// Carry-less multiplier

module spw_crypto_clmul #(
    parameter int unsigned Width = 64,
    parameter int unsigned KaratsubaLevels = 0
) (
    input  logic [  Width-1:0] a_i,
    input  logic [  Width-1:0] b_i,
    output logic [2*Width-2:0] product_o
);

  localparam int unsigned HalfW = Width / 2;
  localparam int unsigned ProductW = 2 * Width - 1;
  localparam int unsigned HalfProductW = Width - 1;

  if (KaratsubaLevels > 0) begin : g_split
    logic [HalfProductW-1:0] low;
    logic [HalfProductW-1:0] high;
    logic [HalfProductW-1:0] summed;
    logic [HalfProductW-1:0] middle;

    // Multiply the halves and the sums of the halves
    spw_crypto_clmul #(
        .Width(HalfW),
        .KaratsubaLevels(KaratsubaLevels - 1)
    ) u_low (
        .a_i      (a_i[HalfW-1:0]),
        .b_i      (b_i[HalfW-1:0]),
        .product_o(low)
    );

    spw_crypto_clmul #(
        .Width(HalfW),
        .KaratsubaLevels(KaratsubaLevels - 1)
    ) u_high (
        .a_i      (a_i[Width-1:HalfW]),
        .b_i      (b_i[Width-1:HalfW]),
        .product_o(high)
    );

    spw_crypto_clmul #(
        .Width(HalfW),
        .KaratsubaLevels(KaratsubaLevels - 1)
    ) u_summed (
        .a_i      (a_i[HalfW-1:0] ^ a_i[Width-1:HalfW]),
        .b_i      (b_i[HalfW-1:0] ^ b_i[Width-1:HalfW]),
        .product_o(summed)
    );

    // Combine the three products
    assign middle = summed ^ low ^ high;
    assign product_o = {high, 1'b0, low} ^ (ProductW'(middle) << HalfW);
  end else begin : g_school
    // Sum each product bit through a balanced XOR tree
    for (genvar k = 0; k < ProductW; k++) begin : g_bit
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
  end

endmodule

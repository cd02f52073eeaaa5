// GF(2^8) inverse in the tower field

module spw_crypto_tower_inverse
  import spw_crypto_field_pkg::*;
(
    input  logic [7:0] value_i,
    output logic [7:0] inverse_o
);

  // Multiply modulo y^4 + y + 1
  function automatic logic [3:0] nibble_multiply(input logic [3:0] a, input logic [3:0] b);
    logic [6:0] product;
    product = '0;
    for (int i = 0; i < 4; i++) begin
      product = product ^ ({3'b000, a & {4{b[i]}}} << i);
    end
    for (int bit_index = 6; bit_index >= 4; bit_index--) begin
      product[bit_index-4+:2] = product[bit_index-4+:2] ^ {2{product[bit_index]}};
    end
    return product[3:0];
  endfunction

  // Invert a * z + b with z^2 = z + lambda through the norm
  logic [3:0] high;
  logic [3:0] low;
  logic [3:0] norm;
  logic [3:0] norm_inverse;

  assign high = value_i[7:4];
  assign low = value_i[3:0];
  assign norm = nibble_multiply(
      nibble_multiply(high, high), TOWER_LAMBDA
  ) ^ nibble_multiply(
      high, low
  ) ^ nibble_multiply(
      low, low
  );
  assign norm_inverse = NIBBLE_INVERSE[norm];
  assign inverse_o = {
    nibble_multiply(high, norm_inverse), nibble_multiply(high ^ low, norm_inverse)
  };

endmodule

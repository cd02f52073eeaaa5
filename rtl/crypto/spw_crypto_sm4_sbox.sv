// SM4 S-box

module spw_crypto_sm4_sbox
  import spw_crypto_pkg::*;
  import spw_crypto_field_pkg::*;
(
    input  logic [7:0] byte_i,
    output logic [7:0] byte_o
);

  // Invert in the tower field between the two affine steps
  logic [7:0] tower_out;

  spw_crypto_tower_inverse u_inverse (
      .value_i  (multiply_bit_matrix(SM4_IN, byte_i) ^ SM4_IN_CONSTANT),
      .inverse_o(tower_out)
  );

  assign byte_o = multiply_bit_matrix(SM4_OUT, tower_out) ^ SM4_OUT_CONSTANT;

endmodule

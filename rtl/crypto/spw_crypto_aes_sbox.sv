// AES S-box

module spw_crypto_aes_sbox
  import spw_crypto_pkg::*;
  import spw_crypto_field_pkg::*;
(
    input  logic       inverse_i,
    input  logic [7:0] byte_i,
    output logic [7:0] byte_o
);

  // Move into the tower field, folding in the inverse affine step
  logic [7:0] tower_in;
  logic [7:0] tower_out;

  assign tower_in = inverse_i ? multiply_bit_matrix(
      AES_INVERSE_IN, byte_i
  ) ^ AES_INVERSE_CONSTANT : multiply_bit_matrix(
      AES_FORWARD_IN, byte_i
  );

  spw_crypto_tower_inverse u_inverse (
      .value_i  (tower_in),
      .inverse_o(tower_out)
  );

  // Move back, folding in the forward affine step
  assign byte_o = inverse_i ? multiply_bit_matrix(
      AES_INVERSE_OUT, tower_out
  ) : multiply_bit_matrix(
      AES_FORWARD_OUT, tower_out
  ) ^ AES_FORWARD_CONSTANT;

endmodule

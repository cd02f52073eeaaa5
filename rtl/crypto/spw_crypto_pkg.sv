// Crypto core types and latencies

package spw_crypto_pkg;

  import spw_pkg::*;
  import spw_if_pkg::*;

  localparam int unsigned CRYPTO_EG_W = 256;
  localparam int unsigned CRYPTO_UIMM_W = 5;

  typedef logic [CRYPTO_EG_W-1:0] crypto_eg_t;
  typedef logic [CRYPTO_UIMM_W-1:0] crypto_uimm_t;

  // One destination group's operands
  typedef struct packed {
    xlane_op_e op;
    ew_e sew;
    crypto_uimm_t uimm;
    crypto_eg_t vd;
    crypto_eg_t vs2;
    crypto_eg_t vs1;
  } crypto_req_t;

  // Cycles from valid_i to valid_o, the same for every instruction of a core
  localparam int unsigned CRYPTO_AES_LATENCY = 3;
  localparam int unsigned CRYPTO_SHA2_LATENCY = 5;
  localparam int unsigned CRYPTO_SM3_LATENCY = 5;
  localparam int unsigned CRYPTO_SM4_LATENCY = 5;
  localparam int unsigned CRYPTO_GHASH_LATENCY = 3;

  // SHA-2 instruction within a path
  typedef enum logic [1:0] {
    SHA2_MESSAGE = 2'd0,
    SHA2_HIGH = 2'd1,
    SHA2_LOW = 2'd2
  } sha2_kind_e;

  function automatic logic [31:0] rol32(input logic [31:0] value, input logic [4:0] amount);
    logic [63:0] doubled;
    doubled = {value, value} << amount;
    return doubled[63:32];
  endfunction

  // Multiply a byte by a bit matrix whose row i selects the bits of output bit i
  function automatic logic [7:0] multiply_bit_matrix(input logic [7:0][7:0] matrix,
                                                     input logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(matrix[i] & value);
    end
    return result;
  endfunction

  // Swap the bytes of a word
  function automatic logic [31:0] byte_swap32(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

endpackage

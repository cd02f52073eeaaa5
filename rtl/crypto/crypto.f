rtl/crypto/spw_crypto_pkg.sv
rtl/crypto/spw_crypto_field_pkg.sv
rtl/crypto/spw_crypto_tower_inverse.sv
rtl/crypto/spw_crypto_aes_sbox.sv
rtl/crypto/spw_crypto_sm4_sbox.sv
rtl/crypto/spw_crypto_aes.sv
rtl/crypto/spw_crypto_sm4.sv
rtl/crypto/spw_crypto_sha2_path.sv
rtl/crypto/spw_crypto_sha2.sv
rtl/crypto/spw_crypto_sm3.sv
rtl/crypto/spw_crypto_clmul.sv
rtl/crypto/spw_crypto_ghash.sv

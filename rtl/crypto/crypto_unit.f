-f rtl/crypto/crypto.f
rtl/crypto/spw_crypto_unit.sv

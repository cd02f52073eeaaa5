# M154 equivalence of the crypto unit with the issue flop reset to one

# Read the algorithm cores as black boxes, since both sides hold the same cores and only the
# request into them is compared.
[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/crypto/crypto.f gold/rtl/crypto/spw_crypto_unit.sv --top spw_crypto_unit
blackbox spw_crypto_aes$* spw_crypto_sha2$* spw_crypto_sm3$* spw_crypto_sm4$* spw_crypto_ghash$*
prep -top spw_crypto_unit
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/crypto/crypto.f rtl/crypto/spw_crypto_unit.sv --top spw_crypto_unit
blackbox spw_crypto_aes$* spw_crypto_sha2$* spw_crypto_sm3$* spw_crypto_sm4$* spw_crypto_ghash$*
prep -top spw_crypto_unit
memory_map
opt_clean

# The issue flop differs in reset, so it is left unmatched. The upper half of vd is not reset and
# is loaded in the cycle after reset by the mutant only, so it is left unmatched too.
[match *]
gold-nomatch issue_q
gate-nomatch issue_q
gold-nomatch vd_high_q
gate-nomatch vd_high_q

# Keep the core select and the halves flag, both reset to zero, in the partition of the core
# request, so that the induction sees them beside the issue flop in the cycle after a reset.
[partition *]
merge core_valid_in core_req
merge core_valid_in issue_high_q
merge core_valid_in core_q
merge core_valid_in halves_q

[strategy sat]
use sat
depth 3

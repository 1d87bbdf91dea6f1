# ============================================================================
# ownership.sby : CCE store buffer ownership proof
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f dv/formal/ownership.f -f dv/formal/bng_fv.f --top bng_fv_own_top
prep -top bng_fv_own_top
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

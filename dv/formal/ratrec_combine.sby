# ============================================================================
# ratrec_combine.sby : saturating repetition sum proof
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_ratrec_combine
prep -top bng_ratrec_combine
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

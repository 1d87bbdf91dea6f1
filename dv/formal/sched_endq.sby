# ============================================================================
# sched_endq.sby : end record order proofs
# ============================================================================

[tasks]
d4
d8

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_sched_endq -G Depth=4 -G JobCountW=3
d8: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_sched_endq -G Depth=8 -G JobCountW=3
prep -top bng_sched_endq
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

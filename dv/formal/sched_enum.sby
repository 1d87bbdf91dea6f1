# ============================================================================
# sched_enum.sby : offer contract of the ue enumerator
# ============================================================================

# The enumerator alone, with the scheduler's start and issue rules assumed

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_ENUM_ALONE -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_sched_enum -G JobCountW=11
prep -top bng_sched_enum
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

# ============================================================================
# sched_scan.sby : offer contract of the scan enumerator
# ============================================================================

# The enumerator alone, with the scheduler's start rule assumed

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_ENUM_ALONE -f rtl/bng_scan.f rtl/bng_sched_enum.sv -f dv/formal/bng_fv.f --top bng_sched_scan -G JobCountW=11
prep -top bng_sched_scan
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

# ============================================================================
# ownership.sby : CCE store buffer ownership proofs
# ============================================================================

# Task ue frees the ue enumerator within its offer contract, which
# sched_enum proves, and task scan frees the scan enumerator the same way, so
# that SCAN_LIMIT ends an occasion at any time

[tasks]
ue
scan

[options]
ue: mode prove
ue: depth 3
scan: mode prove
scan: depth 3

[engines]
ue: smtbmc bitwuzla
scan: smtbmc bitwuzla

[script]
ue: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_ENDQ_WRITES_PROVED -f dv/formal/ownership.f -f dv/formal/bng_fv.f --top bng_fv_own_top
scan: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_ENDQ_WRITES_PROVED -f dv/formal/ownership_scan.f -f dv/formal/bng_fv.f --top bng_fv_own_top -G Build=bng_pkg::BUILD_SCAN
prep -top bng_fv_own_top
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

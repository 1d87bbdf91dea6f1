# ============================================================================
# ownership.sby : CCE store buffer ownership proofs
# ============================================================================

# Task ue frees the ue enumerator within its offer contract, and task scan
# frees the scan enumerator the same way, so that SCAN_LIMIT ends an occasion
# at any time. Task enum runs the ue build with the enumerator itself, which
# also checks its offer contract, and is bounded.

[tasks]
ue
scan
enum

[options]
ue: mode prove
ue: depth 3
scan: mode prove
scan: depth 3
enum: mode bmc
enum: depth 10

[engines]
ue: smtbmc bitwuzla
scan: smtbmc bitwuzla
enum: abc bmc3

[script]
ue: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f dv/formal/ownership.f -f dv/formal/bng_fv.f --top bng_fv_own_top
scan: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f dv/formal/ownership_scan.f -f dv/formal/bng_fv.f --top bng_fv_own_top -G Build=bng_pkg::BUILD_SCAN
enum: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f dv/formal/ownership_enum.f -f dv/formal/bng_fv.f --top bng_fv_own_top
prep -top bng_fv_own_top
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

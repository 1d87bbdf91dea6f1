# ============================================================================
# fifo.sby : FIFO order, loss and duplication proofs
# ============================================================================

[tasks]
d4w3
d3w2

[options]
mode prove

[engines]
abc pdr

[script]
d4w3: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_fifo -G Depth=4 -G Width=3
d3w2: read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_fifo -G Depth=3 -G Width=2
prep -top bng_fifo
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

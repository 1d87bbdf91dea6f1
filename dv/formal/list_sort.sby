# ============================================================================
# list_sort.sby : selection network bounded run, not in make formal
# ============================================================================

[options]
mode bmc
depth 6

[engines]
abc bmc3

[script]
read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -f rtl/bng_ue.f -f dv/formal/bng_fv.f --top bng_list_sort
prep -top bng_list_sort
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

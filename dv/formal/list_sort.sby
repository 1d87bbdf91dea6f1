# ============================================================================
# list_sort.sby : selection network, rank lemmas and one survivor per task
# ============================================================================

# Task li proves the rank lemmas of candidate i, and task rk proves survivor
# k with every lemma assumed

[tasks]
--pycode-begin--
for i in range(16):
    output(f"l{i}")
for k in range(8):
    output(f"r{k}")
--pycode-end--

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
kind = "LEMMA" if task[0] == "l" else "RANK"
output(f"read_slang -D BNG_FORMAL -D BNG_NO_ASSERT -D BNG_FV_LIST_SORT_{kind}={task[1:]} "
       "-f rtl/bng_ue.f rtl/bng_sched_scan.sv -f dv/formal/bng_fv.f --top bng_list_sort")
--pycode-end--
prep -top bng_list_sort
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal

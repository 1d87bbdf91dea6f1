// ============================================================================
// ownership_enum.f : scheduler with the ue enumerator, and ingress
// ============================================================================

+incdir+rtl

rtl/bng_pkg.sv
rtl/bng_ram_sp.sv
rtl/bng_fifo.sv
rtl/bng_ingress.sv
rtl/bng_sched_endq.sv
rtl/bng_sched_scan.sv
rtl/bng_sched.sv
rtl/bng_list_sort.sv
rtl/bng_ratrec_combine.sv
rtl/bng_sched_enum.sv
dv/formal/bng_fv_own_top.sv

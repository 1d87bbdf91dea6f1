// ============================================================================
// ownership_scan.f : scan scheduler and ingress, scan enumerator free
// ============================================================================

+incdir+rtl

rtl/bng_pkg.sv
rtl/bng_ram_sp.sv
rtl/bng_fifo.sv
rtl/bng_ingress.sv
rtl/bng_sched_endq.sv
dv/formal/bng_fv_sched_scan_stub.sv
rtl/bng_sched.sv
rtl/bng_list_sort.sv
rtl/bng_ratrec_combine.sv
rtl/bng_sched_enum.sv
dv/formal/bng_fv_own_top.sv

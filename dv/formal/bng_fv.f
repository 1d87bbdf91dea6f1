// ============================================================================
// bng_fv.f : property checkers and their binds
// ============================================================================

+incdir+dv/formal

dv/formal/bng_fv_fifo.sv
dv/formal/bng_fv_list_sort.sv
dv/formal/bng_fv_ratrec_combine.sv
dv/formal/bng_fv_sched_endq.sv
dv/formal/bng_fv_sched_own.sv
dv/formal/bng_fv_ingress_own.sv
dv/formal/bng_fv_sched_enum.sv
dv/formal/bng_fv_bind.sv

// ============================================================================
// bng_fv_core.f : core checkers and their binds, for simulation
// ============================================================================

// Apart from bng_fv.f, whose checkers the ownership proofs read without the
// core's packages
dv/formal/bng_fv_crc_walk.sv
dv/formal/bng_fv_core_bind.sv

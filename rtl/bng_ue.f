// ============================================================================
// bng_ue.f : source list of the ue build
// ============================================================================

+incdir+rtl

// Packages
rtl/bng_pkg.sv
rtl/bng_tables_pkg.sv
rtl/bng_crc_tables_pkg.sv

// Wrappers
rtl/bng_ram_sp.sv
rtl/bng_reset_sync.sv

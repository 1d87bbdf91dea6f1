// ============================================================================
// bng_core.f : source list of one decoder core
// ============================================================================

+incdir+rtl

// Packages
rtl/bng_pkg.sv
rtl/bng_tables_pkg.sv
rtl/bng_crc_tables_pkg.sv

// Channel buffers and code set-up
rtl/bng_sc_label.sv
rtl/bng_crc_kmap.sv
rtl/bng_chanbuf.sv

// Tree walk and datapath
rtl/bng_sc_ctrl.sv
rtl/bng_sc_lanes.sv
rtl/bng_sc_leaf.sv
rtl/bng_sc.sv

// Metrics, selection and partial sums
rtl/bng_list_sort.sv
rtl/bng_psum.sv
rtl/bng_list.sv

// Distributed CRC
rtl/bng_crc.sv

// Core
rtl/bng_core.sv

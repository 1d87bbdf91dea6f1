// ============================================================================
// bng_core.f : source list of one decoder core
// ============================================================================

+incdir+rtl

// Packages
rtl/bng_pkg.sv
rtl/bng_tables_pkg.sv
rtl/bng_crc_tables_pkg.sv
rtl/bng_crc_pkg.sv

// Wrappers
rtl/bng_fifo.sv

// Channel buffers and node labels
rtl/bng_sc_label.sv
rtl/bng_chanbuf_llr.sv
rtl/bng_chanbuf_setup.sv
rtl/bng_chanbuf.sv

// Tree walk and datapath
rtl/bng_sc_ctrl.sv
rtl/bng_sc_lane_copy.sv
rtl/bng_sc_lane_fg.sv
rtl/bng_sc_lanes.sv
rtl/bng_sc_reduce_path.sv
rtl/bng_sc_reduce.sv
rtl/bng_sc_order.sv
rtl/bng_sc_leaf.sv
rtl/bng_sc.sv

// Metrics, selection and partial sums
rtl/bng_list_sort.sv
rtl/bng_psum_slot.sv
rtl/bng_psum.sv
rtl/bng_list.sv

// Distributed CRC
rtl/bng_crc_table.sv
rtl/bng_crc_queue.sv
rtl/bng_crc_paths.sv
rtl/bng_crc.sv

// Scan RNTI recovery, scan build only
rtl/bng_rntirec.sv

// Core
rtl/bng_core.sv

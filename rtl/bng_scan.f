// ============================================================================
// bng_scan.f : source list of the scan build
// ============================================================================

+incdir+rtl
+define+BNG_BUILD_SCAN

// Packages
rtl/bng_pkg.sv
rtl/bng_tables_pkg.sv
rtl/bng_crc_tables_pkg.sv
rtl/bng_crc_pkg.sv

// Wrappers
rtl/bng_ram_sp.sv
rtl/bng_reset_sync.sv
rtl/bng_fifo.sv

// Register file
rtl/bng_regs.sv

// Ingress and CCE store
rtl/bng_ingress.sv

// Scheduler
rtl/bng_sched_scan.sv
rtl/bng_sched_endq.sv
rtl/bng_sched.sv

// Rate recovery
rtl/bng_ratrec_code.sv
rtl/bng_ratrec_combine.sv
rtl/bng_ratrec_deint.sv
rtl/bng_ratrec_frozen.sv
rtl/bng_ratrec.sv

// Decoder core
rtl/bng_sc_label.sv
rtl/bng_chanbuf_llr.sv
rtl/bng_chanbuf_setup.sv
rtl/bng_chanbuf.sv
rtl/bng_sc_ctrl.sv
rtl/bng_sc_lane_copy.sv
rtl/bng_sc_lane_fg.sv
rtl/bng_sc_lanes.sv
rtl/bng_sc_reduce_path.sv
rtl/bng_sc_reduce.sv
rtl/bng_sc_order.sv
rtl/bng_sc_leaf.sv
rtl/bng_sc.sv
rtl/bng_list_sort.sv
rtl/bng_psum_slot.sv
rtl/bng_psum.sv
rtl/bng_list.sv
rtl/bng_crc_table.sv
rtl/bng_crc_queue.sv
rtl/bng_crc_paths.sv
rtl/bng_crc.sv
rtl/bng_rntirec.sv
rtl/bng_core.sv

// Result DMA
rtl/bng_dma_format.sv
rtl/bng_dma.sv

// Top
rtl/bng_top.sv

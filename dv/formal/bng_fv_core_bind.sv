// ============================================================================
// bng_fv_core_bind.sv : core checker binds for simulation
// ============================================================================

bind bng_core bng_fv_crc_walk u_fv_crc_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dec_start_i  (dec_start),
    .sel_valid_i  (sel_valid),
    .leaf_valid_i (leaf_valid),
    .leaf_count_i (leaf.count),
    .queue_push_i (u_crc.u_queue.queue_push),
    .queue_count_i(u_crc.u_queue.queue_count)
);

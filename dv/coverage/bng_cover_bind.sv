// ============================================================================
// bng_cover_bind.sv : binds of the cover point checkers
// ============================================================================

bind bng_top bng_cover_top u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rst_n            (rst_n),
    .beat_valid_i     (s_axis_tvalid_i),
    .beat_ready_i     (s_axis_tready_o),
    .beat_first_i     (s_axis_tuser_i[0]),
    .beat_data_i      (s_axis_tdata_i),
    .beat_keep_i      (s_axis_tkeep_i),
    .filling_i        (filling),
    .overflow_i       (overflow),
    .dropped_i        (dropped),
    .abandoned_i      (abandoned),
    .apb_access_i     (psel_i && penable_i),
    .apb_write_i      (pwrite_i),
    .apb_addr_i       (paddr_i),
    .apb_go_i         (pwdata_i[1:0]),
    .apb_ready_i      (pready_o),
    .apb_error_i      (pslverr_o),
    .go_full_i        (go_full),
    .abort_i          (abort),
    .pending_i        (sched_pending),
    .halt_i           (halt),
    .axi_idle_i       (axi_idle),
    .job_fire_i       (job_valid && job_ready),
    .job_occasion_i   (job.occasion),
    .job_al_log2_i    (job.al_log2),
    .job_first_cce_i  (job.first_cce),
    .load_start_i     (load_start),
    .load_mode_i      (load_job.code.mode),
    .load_n_log2_i    (load_job.code.n_log2),
    .load_k_i         (load_job.code.k),
    .load_e_i         (load_job.job.e),
    .load_merged_i    (load_job.job.merged),
    .load_rntis_i     (load_job.job.rntis),
    .result_valid_i   (result_valid),
    .result_ready_i   (result_ready),
    .result_detected_i({result[1].detected, result[0].detected}),
    .result_early_i   ({result[1].early, result[0].early}),
    .result_a_i       ({result[1].job.a, result[0].job.a}),
    .result_slot_i    ({result[1].rnti_slot, result[0].rnti_slot}),
    .result_margin_i  ({result[1].margin, result[0].margin}),
    .core_busy_i      (core_busy),
    .end_fire_i       (end_valid && end_ready),
    .end_status_i     (end_info.status),
    .end_decodes_i    (end_info.decodes),
    .end_invalid_i    (end_info.invalid),
    .ring_full_i      (ring_full),
    .watermark_i      (watermark),
    .awvalid_i        (m_axi_awvalid_o),
    .wvalid_i         (m_axi_wvalid_o),
    .bfire_i          (m_axi_bvalid_i && m_axi_bready_o),
    .bresp_i          (m_axi_bresp_i)
);

bind bng_sc_leaf bng_cover_leaf u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_valid_i(step_valid_i),
    .step_first_i(step_first_i),
    .step_leaf_i (step_leaf_i),
    .step_kind_i (step_kind_i),
    .leaf_valid_i(leaf_valid_o),
    .leaf_last_i (leaf_o.last),
    .leaf_count_i(leaf_o.count)
);

bind bng_crc bng_cover_crc u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sel_valid_i  (sel_valid_i),
    .sel_active_i (sel_i.active),
    .sel_parent_i (sel_i.parent),
    .flag_i       (flag),
    .all_flagged_i(flagged_now)
);

bind bng_ratrec_combine bng_cover_combine u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .comb_valid_i(comb_valid_i),
    .comb_add_i  (comb_add_i),
    .comb_mask_i (comb_mask_i),
    .comb_data_i (comb_data_i),
    .stored_i    (old_word)
);

bind bng_rntirec bng_cover_rntirec u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .result_fire_i(result_valid_i && result_ready_i),
    .detected_i   (result_i.detected),
    .negative_i   (result_i.margin < 0),
    .passed_i     (passed)
);

// ============================================================================
// bng_fv_bind.sv : checkers bound into the RTL
// ============================================================================

bind bng_fifo bng_fv_fifo #(
    .Depth(Depth),
    .Width(Width)
) u_fv_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .pop_i      (pop_i),
    .pop_data_o (pop_data_o),
    .empty_o    (empty_o),
    .full_o     (full_o),
    .count_o    (count_o)
);

bind bng_list_sort bng_fv_list_sort u_fv_list_sort (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .cand_metric_i(cand_metric_i),
    .cand_valid_i (cand_valid_i),
    .out_valid_o  (out_valid_o),
    .surv_metric_o(surv_metric_o),
    .surv_src_o   (surv_src_o),
    .surv_valid_o (surv_valid_o),
    .s1_valid_q   (s1_valid_q),
    .rank         (rank)
);

bind bng_ratrec_combine bng_fv_ratrec_combine u_fv_ratrec_combine (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .comb_valid_i(comb_valid_i),
    .comb_index_i(comb_index_i),
    .comb_add_i  (comb_add_i),
    .comb_mask_i (comb_mask_i),
    .comb_data_i (comb_data_i),
    .words_o     (words_o)
);

bind bng_sched_endq bng_fv_sched_endq #(
    .Depth    (Depth),
    .NumWrite (NumWrite),
    .JobCountW(JobCountW)
) u_fv_sched_endq (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .wr_valid_i         (wr_valid_i),
    .wr_info_i          (wr_info_i),
    .wr_skipped_jobs_i  (wr_skipped_jobs_i),
    .end_valid_o        (end_valid_o),
    .end_o              (end_o),
    .end_ready_i        (end_ready_i),
    .head_occasion_o    (head_occasion_o),
    .emit_o             (emit_o),
    .emit_cancelled_o   (emit_cancelled_o),
    .emit_skipped_jobs_o(emit_skipped_jobs_o),
    .full_q             (full_q),
    .entry_q            (entry_q),
    .skipped_jobs_q     (skipped_jobs_q)
);

bind bng_sched bng_fv_sched_own u_fv_sched_own (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .go_i           (go_i),
    .go_buffer_i    (go_buffer_i),
    .go_reuse_i     (go_reuse_i),
    .abort_i        (abort_i),
    .discard_i      (discard_i),
    .go_full_o      (go_full_o),
    .owned_o        (owned_o),
    .valid_i        (valid_i),
    .filling_i      (filling_i),
    .fill_start_i   (fill_start_i),
    .job_valid_o    (job_valid_o),
    .job_buffer     (job_o.buffer),
    .job_ready_i    (job_ready_i),
    .rr_reading_i   (rr_reading_i),
    .rr_idle_i      (rr_idle_i),
    .result_valid_i (result_valid_i),
    .result_ready_i (result_ready_i),
    .result_occasion({result_i[1].job.occasion, result_i[0].job.occasion}),
    .start_d        (start_d),
    .start          (start),
    .pend_valid_q   (pend_valid_q),
    .pend_buffer_q  (pend_buffer_q),
    .pend_reuse_q   (pend_reuse_q),
    .run_valid_q    (run_valid_q),
    .limit_end      (limit_end),
    .run_buffer_q   (run_buffer_q),
    .held_q         (held_q),
    .head_occ       (head_occ),
    .outstanding_q  (outstanding_q),
    .enum_offer     (enum_offer),
    .issue          (issue),
    .end_valid_o    (end_valid_o),
    .occasion_o     (occasion_o),
    .run_occ_q      (run_occ_q),
    .open_q         (open_q),
    .drain_valid_q  (drain_valid_q),
    .drain_occ_q    (drain_occ_q),
    .end_full       (u_endq.full_q)
);

bind bng_ingress bng_fv_ingress_own u_fv_ingress_own (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .owned_i        (owned_i),
    .valid_o        (valid_o),
    .filling_o      (filling_o),
    .wr_valid_q     (wr_valid_q),
    .wr_buffer_q    (wr_buffer_q)
);

bind bng_sched_enum bng_fv_sched_enum u_fv_sched_enum (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .issue_i       (issue_i),
    .flush_i       (flush_i),
    .run_occasion_i(run_occasion_i),
    .run_buffer_i  (run_buffer_i),
    .job_valid_o   (job_valid_o),
    .job_o         (job_o),
    .job_ready_i   (job_ready_i),
    .offer_o       (offer_o),
    .remaining_o   (remaining_o),
    .pipe_busy     (m_valid_q || v_valid_q)
);

bind bng_sched_scan bng_fv_sched_enum #(
    .HeldRule(1'b0)
) u_fv_sched_enum (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .issue_i       (issue_i),
    .flush_i       (flush_i),
    .run_occasion_i(run_occasion_i),
    .run_buffer_i  (run_buffer_i),
    .job_valid_o   (job_valid_o),
    .job_o         (job_o),
    .job_ready_i   (job_ready_i),
    .offer_o       (offer_o),
    .remaining_o   (remaining_o),
    .pipe_busy     (1'b0)
);

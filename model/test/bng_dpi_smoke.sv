// ============================================================================
// bng_dpi_smoke.sv : DPI imports linked into Verilator
// ============================================================================

module bng_dpi_smoke;

  import bng_dpi_pkg::*;

  initial begin
    chandle job;
    chandle dec;
    chandle copy;
    chandle counts;
    bit [DpiPayloadMax-1:0] sent;
    bit [DpiPayloadMax-1:0] seen;
    int errors;
    int mismatches;

    errors = 0;
    mismatches = 0;

    // Noiseless job, RNTI in slot 1
    job = bng_dpi_job_new(40, 1024, 'h4601, 9, 0.0, JobNoiseless);
    if (job == null) $fatal(1, "bng_dpi_job_new returned null");
    if (bng_dpi_job_n_log2(job) != 9 || bng_dpi_job_k(job) != 64) errors++;
    if (bng_dpi_job_mode(job) != ModeRepetition) errors++;

    dec = bng_dpi_decode(job, 'b0011, 'h1234, 'h4601, 0, 0, 0);
    if (bng_dpi_dec_detected(dec) != 1 || bng_dpi_dec_rnti_slot(dec) != 1) errors++;
    if (bng_dpi_dec_rnti(dec) != 'h4601 || bng_dpi_dec_early(dec) != 0) errors++;
    for (int i = 0; i < 40; i++) begin
      if (bng_dpi_dec_payload_bit(dec, i) != bng_dpi_job_payload_bit(job, i)) errors++;
    end
    // Fast-leaf walk of K = 64 at N = 512, as in the decode cost table
    if (bng_dpi_dec_rounds(dec) != 55 || bng_dpi_dec_walk_rounds(dec) != 55) errors++;
    if (bng_dpi_dec_round_active(dec, 54) != 8 || bng_dpi_dec_round_metric(dec, 54, 0) != 0)
      errors++;
    if (bng_dpi_dec_leaves_kind(dec, 2) != 10 || bng_dpi_dec_leaves_kind(dec, 4) != 8) errors++;

    // The noiseless decode counts as correct
    counts = bng_dpi_counts_new();
    sent   = '0;
    seen   = '0;
    for (int i = 0; i < 40; i++) begin
      sent[i] = bng_dpi_job_payload_bit(job, i) != 0;
      seen[i] = bng_dpi_dec_payload_bit(dec, i) != 0;
    end
    bng_dpi_counts_add(counts, 40, 0, 'h4601, sent, 1, 0, bng_dpi_dec_rnti(dec), seen);
    if (bng_dpi_counts_frames(counts) != 1 || bng_dpi_counts_block_errors(counts) != 0) errors++;
    if (bng_dpi_counts_detections(counts) != 1 || bng_dpi_counts_false_detections(counts) != 0)
      errors++;
    bng_dpi_counts_free(counts);

    // Stored LLRs pushed back through an empty job give the same channel LLRs
    copy = bng_dpi_job_empty(40, 1024);
    for (int i = 0; i < 1024; i++) begin
      bng_dpi_job_set_store_llr(copy, i, bng_dpi_job_store_llr(job, i));
    end
    bng_dpi_job_recover(copy);
    for (int i = 0; i < 512; i++) begin
      if (bng_dpi_job_chan_llr(copy, i) != bng_dpi_job_chan_llr(job, i)) mismatches++;
    end

    // Invalid job
    if (bng_dpi_job_new(140, 100, 0, 1, 0.0, 0) != null) errors++;

    bng_dpi_dec_free(dec);
    bng_dpi_job_free(copy);
    bng_dpi_job_free(job);
    if (errors != 0 || mismatches != 0) begin
      $fatal(1, "bng_dpi_smoke: %0d errors, %0d LLR mismatches", errors, mismatches);
    end
    $display("bng_dpi_smoke: PASS");
    $finish;
  end

endmodule

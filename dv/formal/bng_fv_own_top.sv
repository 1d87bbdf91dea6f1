// ============================================================================
// bng_fv_own_top.sv : ingress and scheduler joined for the ownership proof
// ============================================================================

// Every other unit is left out, so its outputs are free inputs here, bounded
// by the environment properties of the bound checkers. Rate recovery does not
// read the store, because store reads play no part in ownership.
module bng_fv_own_top
  import bng_pkg::*;
#(
    parameter build_e Build = BUILD_UE
) (
    input logic clk_i,
    input logic rst_ni,

    // Stream
    input  logic                              s_axis_tvalid_i,
    output logic                              s_axis_tready_o,
    input  logic [WORD_LLRS*STREAM_LLR_W-1:0] s_axis_tdata_i,
    input  logic [             WORD_LLRS-1:0] s_axis_tkeep_i,
    input  logic                              s_axis_tlast_i,
    input  logic [                       1:0] s_axis_tuser_i,

    // Register file
    input  logic                       go_i,
    input  logic                       go_buffer_i,
    input  logic                       go_reuse_i,
    input  occ_config_t                live_cfg_i,
    input  logic                       abort_i,
    input  logic        [NUM_BUFS-1:0] discard_i,
    output logic        [NUM_BUFS-1:0] owned_o,

    // Rate recovery
    output logic                job_valid_o,
    output job_t                job_o,
    input  logic                job_ready_i,
    input  logic [NUM_BUFS-1:0] rr_reading_i,
    input  logic                rr_idle_i,

    // Cores and DMA
    input  logic         [NUM_CORES-1:0] chan_release_i,
    input  logic         [NUM_CORES-1:0] result_valid_i,
    input  logic         [NUM_CORES-1:0] result_ready_i,
    input  core_result_t [NUM_CORES-1:0] result_i,
    output logic                         end_valid_o,
    output end_info_t                    end_o,
    input  logic                         end_ready_i
);

  logic        [ NUM_BUFS-1:0]                      valid_clear;
  logic        [ NUM_BUFS-1:0]                      buffer_valid;
  logic        [ NUM_BUFS-1:0]                      filling;
  logic        [ NUM_BUFS-1:0]                      fill_start;
  logic        [ NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len;
  logic        [ NUM_BUFS-1:0]                      fill_done;
  logic                                             overflow;
  logic                                             dropped;
  logic                                             abandoned;
  store_word_t                                      store_rd_data;
  logic                                             go_full;
  logic        [    OCC_W-1:0]                      occasion;
  logic                                             busy;
  logic                                             pending;
  logic        [SKIPPED_W-1:0]                      skipped_inc;

  bng_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tkeep_i   (s_axis_tkeep_i),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .owned_i          (owned_o),
      .valid_clear_i    (valid_clear),
      .valid_o          (buffer_valid),
      .filling_o        (filling),
      .fill_start_o     (fill_start),
      .fill_len_o       (fill_len),
      .fill_done_o      (fill_done),
      .overflow_o       (overflow),
      .dropped_o        (dropped),
      .abandoned_o      (abandoned),
      .store_rd_i       (1'b0),
      .store_rd_buffer_i(1'b0),
      .store_rd_addr_i  ('0),
      .store_rd_data_o  (store_rd_data)
  );

  bng_sched #(
      .Build(Build)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .go_i          (go_i),
      .go_buffer_i   (go_buffer_i),
      .go_reuse_i    (go_reuse_i),
      .live_cfg_i    (live_cfg_i),
      .abort_i       (abort_i),
      .discard_i     (discard_i),
      .go_full_o     (go_full),
      .occasion_o    (occasion),
      .busy_o        (busy),
      .pending_o     (pending),
      .owned_o       (owned_o),
      .skipped_inc_o (skipped_inc),
      .valid_clear_o (valid_clear),
      .valid_i       (buffer_valid),
      .filling_i     (filling),
      .fill_start_i  (fill_start),
      .fill_len_i    (fill_len),
      .job_valid_o   (job_valid_o),
      .job_o         (job_o),
      .job_ready_i   (job_ready_i),
      .rr_reading_i  (rr_reading_i),
      .rr_idle_i     (rr_idle_i),
      .chan_release_i(chan_release_i),
      .result_valid_i(result_valid_i),
      .result_ready_i(result_ready_i),
      .result_i      (result_i),
      .end_valid_o   (end_valid_o),
      .end_o         (end_o),
      .end_ready_i   (end_ready_i)
  );

endmodule

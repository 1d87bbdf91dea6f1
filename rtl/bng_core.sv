// ============================================================================
// bng_core.sv : one decoder core
// ============================================================================

`include "bng_assert.svh"

module bng_core
  import bng_pkg::*;
  import bng_crc_pkg::crc_residue_t;
#(
    parameter build_e      Build  = BUILD_UE,
    parameter int unsigned CoreId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel buffer load
    input logic                         load_start_i,
    input core_job_t                    load_job_i,
    input logic                         chan_we_i,
    input logic       [CHAN_ADDR_W-1:0] chan_addr_i,
    input chan_word_t                   chan_data_i,
    input logic                         load_done_i,
    input logic       [      N_MAX-1:0] frozen_i,

    // Result
    output logic         result_valid_o,
    output core_result_t result_o,
    input  logic         result_ready_i,
    output logic         chan_release_o,
    output logic         busy_o,

    // Selection trace
    output logic               trace_valid_o,
    output sel_bcast_t         trace_sel_o,
    output metric_t    [L-1:0] trace_metrics_o
);

  localparam int unsigned ElemLog = $clog2(LANE_ELEMS);
  localparam int unsigned ChunkW = LOG_N_MAX - 1 - ElemLog;

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                                            dec_ready;
  logic                                            dec_start;
  llr_t        [     N_MAX-1:0]                    dec_llr;
  logic        [     N_MAX-1:0]                    dec_frozen;
  node_label_e [TREE_NODES-1:0]                    dec_labels;
  core_job_t                                       dec_job;
  logic                                            dec_release;

  logic                                            list_req_valid;
  list_req_t                                       list_req;
  logic                                            list_req_ready;
  logic                                            sel_valid;
  sel_bcast_t                                      sel;
  metric_t     [         L-1:0]                    metrics;
  logic        [         L-1:0]                    active;

  logic                                            psum_we;
  logic        [   LOG_N_W-1:0]                    psum_leaf_log;
  logic        [   LOG_N_W-1:0]                    psum_level;
  logic        [         L-1:0][LEAF_INFO_MAX-1:0] psum_x;
  logic        [   LOG_N_W-1:0]                    psum_rd_stage;
  logic        [    ChunkW-1:0]                    psum_rd_chunk;
  logic        [         L-1:0][   LANE_ELEMS-1:0] psum_rd;

  logic                                            leaf_valid;
  leaf_info_t                                      leaf;
  logic                                            flag_valid;
  logic                                            all_flagged;
  logic                                            dec_end;
  logic                                            early;
  logic                                            final_wait;

  // ==========================================================================
  // Channel buffers
  // ==========================================================================

  bng_chanbuf u_chanbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_start_i  (load_start_i),
      .load_job_i    (load_job_i),
      .chan_we_i     (chan_we_i),
      .chan_addr_i   (chan_addr_i),
      .chan_data_i   (chan_data_i),
      .load_done_i   (load_done_i),
      .frozen_i      (frozen_i),
      .chan_release_o(chan_release_o),
      .dec_ready_o   (dec_ready),
      .dec_start_i   (dec_start),
      .dec_llr_o     (dec_llr),
      .dec_frozen_o  (dec_frozen),
      .dec_labels_o  (dec_labels),
      .dec_job_o     (dec_job),
      .dec_release_i (dec_release)
  );

  // ==========================================================================
  // Tree walk and datapath
  // ==========================================================================

  bng_sc u_sc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_ready_i     (dec_ready),
      .dec_start_o     (dec_start),
      .dec_n_log2_i    (dec_job.code.n_log2),
      .dec_llr_i       (dec_llr),
      .dec_labels_i    (dec_labels),
      .list_req_valid_o(list_req_valid),
      .list_req_o      (list_req),
      .list_req_ready_i(list_req_ready),
      .sel_valid_i     (sel_valid),
      .sel_i           (sel),
      .active_i        (active),
      .psum_we_o       (psum_we),
      .psum_leaf_log_o (psum_leaf_log),
      .psum_level_o    (psum_level),
      .psum_x_o        (psum_x),
      .psum_rd_stage_o (psum_rd_stage),
      .psum_rd_chunk_o (psum_rd_chunk),
      .psum_rd_i       (psum_rd),
      .leaf_valid_o    (leaf_valid),
      .leaf_o          (leaf),
      .flag_valid_i    (flag_valid),
      .all_flagged_i   (all_flagged),
      .dec_end_o       (dec_end),
      .early_o         (early),
      .final_wait_i    (final_wait),
      .busy_o          (busy_o)
  );

  // ==========================================================================
  // Path metrics, selection and partial sums
  // ==========================================================================

  bng_list u_list (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_start_i     (dec_start),
      .list_req_valid_i(list_req_valid),
      .list_req_i      (list_req),
      .list_req_ready_o(list_req_ready),
      .sel_valid_o     (sel_valid),
      .sel_o           (sel),
      .psum_we_i       (psum_we),
      .psum_leaf_log_i (psum_leaf_log),
      .psum_level_i    (psum_level),
      .psum_x_i        (psum_x),
      .psum_rd_stage_i (psum_rd_stage),
      .psum_rd_chunk_i (psum_rd_chunk),
      .psum_rd_o       (psum_rd),
      .metrics_o       (metrics),
      .active_o        (active),
      .trace_valid_o   (trace_valid_o),
      .trace_sel_o     (trace_sel_o),
      .trace_metrics_o (trace_metrics_o)
  );

  // ==========================================================================
  // Distributed CRC and result
  // ==========================================================================

  logic         crc_result_valid;
  core_result_t crc_result;
  crc_residue_t crc_residue;
  logic         crc_result_ready;

  bng_crc #(
      .Build(Build)
  ) u_crc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_start_i   (dec_start),
      .dec_job_i     (dec_job),
      .sel_valid_i   (sel_valid),
      .sel_i         (sel),
      .leaf_valid_i  (leaf_valid),
      .leaf_i        (leaf),
      .flag_valid_o  (flag_valid),
      .all_flagged_o (all_flagged),
      .dec_end_i     (dec_end),
      .early_i       (early),
      .metrics_i     (metrics),
      .active_i      (active),
      .final_wait_o  (final_wait),
      .dec_release_o (dec_release),
      .result_valid_o(crc_result_valid),
      .result_o      (crc_result),
      .residue_o     (crc_residue),
      .result_ready_i(crc_result_ready)
  );

  // ==========================================================================
  // Scan RNTI recovery
  // ==========================================================================

  if (Build == BUILD_SCAN) begin : gen_scan
    bng_rntirec u_rntirec (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .result_valid_i(crc_result_valid),
        .result_i      (crc_result),
        .residue_i     (crc_residue),
        .result_ready_o(crc_result_ready),
        .result_valid_o(result_valid_o),
        .result_o      (result_o),
        .result_ready_i(result_ready_i)
    );
  end else begin : gen_ue
    // The ue build takes its RNTI from the mask, and the residue is zero
    logic unused_residue;

    assign result_valid_o   = crc_result_valid;
    assign result_o         = crc_result;
    assign crc_result_ready = result_ready_i;
    assign unused_residue   = ^crc_residue;
  end

  // The frozen mask is carried in the flat view for the fast leaves. The
  // tree walk reads the node labels alone.
  logic unused_frozen;

  assign unused_frozen = ^dec_frozen;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `BNG_ASSERT_KNOWN(ReleaseKnown, chan_release_o)
  `BNG_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i, result_o)
  `BNG_ASSERT(ResultOfThisCore, result_valid_o |-> int'(result_o.job.core) == CoreId)
  `BNG_ASSERT(ReleaseIsPulse, chan_release_o |-> !$past(chan_release_o))

endmodule

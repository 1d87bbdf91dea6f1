// ============================================================================
// bng_sc.sv : SC datapath, tree walk and leaf processors
// ============================================================================

`include "bng_assert.svh"

module bng_sc
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW  = LOG_N_MAX - 1 - ElemLog
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            dec_ready_i,
    output logic                                            dec_start_o,
    input  logic        [   LOG_N_W-1:0]                    dec_n_log2_i,
    input  llr_t        [     N_MAX-1:0]                    dec_llr_i,
    input  node_label_e [TREE_NODES-1:0]                    dec_labels_i,
    output logic                                            list_req_valid_o,
    output list_req_t                                       list_req_o,
    input  logic                                            list_req_ready_i,
    input  logic                                            sel_valid_i,
    input  sel_bcast_t                                      sel_i,
    input  logic        [         L-1:0]                    active_i,
    output logic                                            psum_we_o,
    output logic        [   LOG_N_W-1:0]                    psum_leaf_log_o,
    output logic        [   LOG_N_W-1:0]                    psum_level_o,
    output logic        [         L-1:0][LEAF_INFO_MAX-1:0] psum_x_o,
    output logic        [   LOG_N_W-1:0]                    psum_rd_stage_o,
    output logic        [    ChunkW-1:0]                    psum_rd_chunk_o,
    input  logic        [         L-1:0][   LANE_ELEMS-1:0] psum_rd_i,
    output logic                                            leaf_valid_o,
    output leaf_info_t                                      leaf_o,
    input  logic                                            flag_valid_i,
    input  logic                                            all_flagged_i,
    output logic                                            dec_end_o,
    output logic                                            early_o,
    input  logic                                            final_wait_i,
    output logic                                            busy_o
);

  logic [LOG_N_W-1:0] n_log2;
  logic step_valid;
  logic step_right;
  logic step_root;
  logic [LOG_N_W-1:0] step_stage;
  logic [ChunkW-1:0] step_chunk;
  logic step_first;
  logic step_last;
  logic step_leaf;
  leaf_kind_e step_kind;
  logic [LOG_N_W-1:0] leaf_level;
  logic leaf_final;
  logic leaf_ready;
  logic leaf_idle;
  logic leaf_done;
  logic leaf_stop;
  llr_t [L-1:0][LANE_ELEMS-1:0] child_llr;

  // ==========================================================================
  // Tree walk
  // ==========================================================================

  bng_sc_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dec_ready_i  (dec_ready_i),
      .dec_start_o  (dec_start_o),
      .n_log2_i     (dec_n_log2_i),
      .labels_i     (dec_labels_i),
      .dec_end_o    (dec_end_o),
      .early_o      (early_o),
      .final_wait_i (final_wait_i),
      .busy_o       (busy_o),
      .n_log2_o     (n_log2),
      .step_valid_o (step_valid),
      .step_right_o (step_right),
      .step_root_o  (step_root),
      .step_stage_o (step_stage),
      .step_chunk_o (step_chunk),
      .step_first_o (step_first),
      .step_last_o  (step_last),
      .step_leaf_o  (step_leaf),
      .step_kind_o  (step_kind),
      .leaf_level_o (leaf_level),
      .leaf_final_o (leaf_final),
      .leaf_ready_i (leaf_ready),
      .leaf_idle_i  (leaf_idle),
      .leaf_done_i  (leaf_done),
      .leaf_valid_i (leaf_valid_o),
      .leaf_stop_o  (leaf_stop),
      .flag_valid_i (flag_valid_i),
      .all_flagged_i(all_flagged_i)
  );

  // ==========================================================================
  // Path lanes
  // ==========================================================================

  bng_sc_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_start_i (dec_start_o),
      .n_log2_i    (n_log2),
      .chan_llr_i  (dec_llr_i),
      .step_valid_i(step_valid),
      .step_right_i(step_right),
      .step_root_i (step_root),
      .step_stage_i(step_stage),
      .step_chunk_i(step_chunk),
      .beta_i      (psum_rd_i),
      .active_i    (active_i),
      .sel_valid_i (sel_valid_i),
      .sel_parent_i(sel_i.parent),
      .child_llr_o (child_llr)
  );

  // The g step reads the left child's partial sums
  assign psum_rd_stage_o = step_stage - 1'b1;
  assign psum_rd_chunk_o = step_chunk;

  // ==========================================================================
  // Leaves
  // ==========================================================================

  bng_sc_leaf u_leaf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_start_i     (dec_start_o),
      .step_valid_i    (step_valid),
      .step_first_i    (step_first),
      .step_last_i     (step_last),
      .step_leaf_i     (step_leaf),
      .step_kind_i     (step_kind),
      .step_stage_i    (step_stage),
      .leaf_level_i    (leaf_level),
      .leaf_final_i    (leaf_final),
      .child_llr_i     (child_llr),
      .active_i        (active_i),
      .sel_valid_i     (sel_valid_i),
      .sel_parent_i    (sel_i.parent),
      .sel_choice_i    (sel_i.choice),
      .leaf_ready_o    (leaf_ready),
      .leaf_idle_o     (leaf_idle),
      .leaf_done_o     (leaf_done),
      .stop_i          (leaf_stop),
      .list_req_valid_o(list_req_valid_o),
      .list_req_o      (list_req_o),
      .list_req_ready_i(list_req_ready_i),
      .leaf_valid_o    (leaf_valid_o),
      .leaf_o          (leaf_o),
      .psum_we_o       (psum_we_o),
      .psum_leaf_log_o (psum_leaf_log_o),
      .psum_level_o    (psum_level_o),
      .psum_x_o        (psum_x_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(SelectKeepsSlotZero, sel_valid_i |-> sel_i.active[0])
  `BNG_ASSERT(NoRequestWhenIdle, !busy_o |-> !list_req_valid_o)
  `BNG_ASSERT(ActiveFromSlotZero, busy_o |-> ((active_i & (active_i + 1'b1)) == '0))
  `BNG_ASSERT_KNOWN(DecStartKnown, dec_start_o)
  `BNG_ASSERT_KNOWN(DecEndKnown, dec_end_o)

endmodule

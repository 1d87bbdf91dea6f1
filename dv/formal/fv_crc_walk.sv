// ============================================================================
// fv_crc_walk.sv : formal harness of the leaf walk feeding the CRC queue
// ============================================================================

module fv_crc_walk
  import bng_pkg::*;
  import bng_crc_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW  = LOG_N_MAX - 1 - ElemLog
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      dec_ready_i,
    input logic        [   LOG_N_W-1:0]              n_log2_i,
    input node_label_e [TREE_NODES-1:0]              labels_i,
    input logic                                      final_wait_i,
    input logic                                      flag_valid_i,
    input logic                                      all_flagged_i,
    input llr_t        [         L-1:0][LANE_ELEMS-1:0] child_llr_i,
    input logic        [         L-1:0]              active_i,
    input logic        [         L-1:0][SLOT_W-1:0]  sel_parent_i,
    input logic        [         L-1:0]              sel_choice_i
);

  // ==========================================================================
  // Walk controller and leaves under test
  // ==========================================================================

  logic               dec_start;
  logic               dec_end;
  logic               early;
  logic               busy;
  logic [LOG_N_W-1:0] n_log2;
  logic               step_valid;
  logic               step_right;
  logic               step_root;
  logic [LOG_N_W-1:0] step_stage;
  logic [ ChunkW-1:0] step_chunk;
  logic               step_first;
  logic               step_last;
  logic               step_leaf;
  leaf_kind_e         step_kind;
  logic [LOG_N_W-1:0] leaf_level;
  logic               leaf_final;
  logic               leaf_ready;
  logic               leaf_idle;
  logic               leaf_done;
  logic               leaf_valid;
  logic               leaf_stop;

  bng_sc_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dec_ready_i  (dec_ready_i),
      .dec_start_o  (dec_start),
      .n_log2_i     (n_log2_i),
      .labels_i     (labels_i),
      .dec_end_o    (dec_end),
      .early_o      (early),
      .final_wait_i (final_wait_i),
      .busy_o       (busy),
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
      .leaf_valid_i (leaf_valid),
      .leaf_stop_o  (leaf_stop),
      .flag_valid_i (flag_valid_i),
      .all_flagged_i(all_flagged_i)
  );

  logic                            req_valid;
  list_req_t                       req;
  logic                            req_ready;
  logic                            sel_valid;
  leaf_info_t                      leaf_info;
  logic                            psum_we;
  logic [LOG_N_W-1:0]              psum_leaf_log;
  logic [LOG_N_W-1:0]              psum_level;
  logic [L-1:0][LEAF_INFO_MAX-1:0] psum_x;

  bng_sc_leaf u_leaf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_start_i     (dec_start),
      .step_valid_i    (step_valid),
      .step_first_i    (step_first),
      .step_last_i     (step_last),
      .step_leaf_i     (step_leaf),
      .step_kind_i     (step_kind),
      .step_stage_i    (step_stage),
      .leaf_level_i    (leaf_level),
      .leaf_final_i    (leaf_final),
      .child_llr_i     (child_llr_i),
      .active_i        (active_i),
      .sel_valid_i     (sel_valid),
      .sel_parent_i    (sel_parent_i),
      .sel_choice_i    (sel_choice_i),
      .leaf_ready_o    (leaf_ready),
      .leaf_idle_o     (leaf_idle),
      .leaf_done_o     (leaf_done),
      .stop_i          (leaf_stop),
      .list_req_valid_o(req_valid),
      .list_req_o      (req),
      .list_req_ready_i(req_ready),
      .leaf_valid_o    (leaf_valid),
      .leaf_o          (leaf_info),
      .psum_we_o       (psum_we),
      .psum_leaf_log_o (psum_leaf_log),
      .psum_level_o    (psum_level),
      .psum_x_o        (psum_x)
  );

  // ==========================================================================
  // List handshake
  // ==========================================================================

  // bng_list as the leaf sees it
  logic list_busy_q;
  logic sort_first_q;
  logic sort_second_q;
  logic chained;
  logic select_go;

  bng_fv_list_model u_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dec_start_i(dec_start),
      .req_valid_i(req_valid),
      .req_i      (req),
      .req_ready_o(req_ready),
      .sel_valid_o(sel_valid),
      .busy_o     (list_busy_q),
      .first_o    (sort_first_q),
      .chained_o  (chained),
      .select_go_o(select_go)
  );

  assign sort_second_q = sel_valid;

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // The initial value marks the first cycle of a proof, which starts in reset
  logic booted_q = 1'b0;

  always_ff @(posedge clk_i) begin
    booted_q <= 1'b1;
  end

  logic code_size;
  logic active_from_zero;

  assign code_size = !dec_start ||
      ((n_log2_i >= LOG_N_W'(LOG_N_MIN)) && (n_log2_i <= LOG_N_W'(LOG_N_MAX)));
  assign active_from_zero = active_i[0] && ((active_i & (active_i + 1'b1)) == '0);

  always_comb begin
    if (!booted_q) begin
      StartInReset : assume (!rst_ni);
    end
    if (rst_ni) begin
      CodeSizeInRange : assume (code_size);
      ActiveFromSlotZero : assume (active_from_zero);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The CRC queue is not part of this proof, so the checker's two queue
  // properties hold here trivially. crc_queue/walk proves them.
  bng_fv_crc_walk u_fv_crc_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dec_start_i  (dec_start),
      .sel_valid_i  (sel_valid),
      .leaf_valid_i (leaf_valid),
      .leaf_count_i (leaf_info.count),
      .queue_push_i (1'b0),
      .queue_count_i('0)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Invariants of the walk, the leaf and the model of bng_list that
  // k-induction needs to rule out unreachable starting states. The states of
  // bng_sc_ctrl are compared by their encoding: SC_CTRL_IDLE 0, SC_CTRL_RUN 1,
  // SC_CTRL_WAIT_LEAF 2, SC_CTRL_STOP 5 and SC_CTRL_END 6.
  logic [4:0] gap;
  logic [2:0] rounds;
  logic [2:0] leaf_last_round;
  logic       leaf_consistent;
  logic       ctrl_consistent;
  logic       held_taken;
  logic       rep_pending;
  logic       walk_waits;
  logic       rounds_in_order;
  logic       sums_before_rounds;
  logic [4:0] ranks_due;
  logic       ranks_ahead;
  logic       no_step_selecting;
  logic       select_answers;
  logic       held_when_valid;
  logic       ranks_bounded;
  logic       idle_between_decodes;
  logic       stop_is_early;
  logic       rounds_follow_leaf;
  logic       pipe_ordered;
  logic       go_spaced;
  logic       first_spaced;

  assign gap    = u_fv_crc_walk.gap_q;
  assign rounds = u_fv_crc_walk.rounds_q;

  // Rounds of the pending leaf, as bng_sc_leaf sets them at its start
  always_comb begin
    leaf_last_round = '0;
    if (u_leaf.kind_q == LEAF_RATE1) begin
      leaf_last_round = (u_leaf.log_q == 4'd1) ? 3'd1 : (u_leaf.log_q == 4'd2) ? 3'd3 : 3'd6;
    end else if (u_leaf.kind_q == LEAF_SPC) begin
      leaf_last_round = (u_leaf.log_q == 4'd1) ? 3'd0 : (u_leaf.log_q == 4'd2) ? 3'd2 : 3'd6;
    end
  end

  assign leaf_consistent = !u_leaf.pending_q ||
      ((u_leaf.kind_q inside {LEAF_BIT, LEAF_REP, LEAF_RATE1, LEAF_SPC}) &&
       ((u_leaf.kind_q == LEAF_BIT) == (u_leaf.log_q == '0)) &&
       (u_leaf.log_q <= 4'(LEAF_LOG_MAX) || (u_leaf.kind_q == LEAF_REP)) &&
       (u_leaf.last_round_q == leaf_last_round) &&
       (u_leaf.round_q <= u_leaf.last_round_q));

  // Node, size and kind of the step in SC_CTRL_RUN and SC_CTRL_WAIT_LEAF
  assign ctrl_consistent = !((u_ctrl.state_q == 3'd1) || (u_ctrl.state_q == 3'd2)) ||
      ((u_ctrl.state_q != 3'd1) || (u_ctrl.chunk_q <= u_ctrl.chunk_last)) &&
      ((u_ctrl.state_q != 3'd2) || u_ctrl.final_q || (u_ctrl.chunk_q == '0)) &&
      (u_ctrl.stage_q >= 4'd1) && (u_ctrl.stage_q <= u_ctrl.n_q) &&
      (u_ctrl.n_q >= 4'(LOG_N_MIN)) && (u_ctrl.n_q <= 4'(LOG_N_MAX)) &&
      ((u_ctrl.node_q >> (u_ctrl.n_q - u_ctrl.child_log)) == 10'd1) &&
      ((u_ctrl.child_log != '0) || u_ctrl.leaf_q) &&
      (!u_ctrl.leaf_q ||
       ((((u_ctrl.kind_q == LEAF_BIT) == (u_ctrl.child_log == '0)) ||
         (u_ctrl.kind_q == LEAF_RATE0)) &&
        ((u_ctrl.kind_q == LEAF_RATE0) || (u_ctrl.kind_q == LEAF_BIT) ||
         (u_ctrl.kind_q == LEAF_REP) || (u_ctrl.child_log <= 4'(LEAF_LOG_MAX))) &&
        (u_ctrl.kind_q inside {LEAF_RATE0, LEAF_BIT, LEAF_REP, LEAF_RATE1, LEAF_SPC})));

  assign rep_pending = (gap != '0) && ((u_ctrl.state_q != 3'd1) || !u_ctrl.leaf_q ||
      (u_ctrl.kind_q != LEAF_REP) || (u_ctrl.chunk_q == '0) || u_leaf.pending_q || u_ctrl.early_q);

  // A selecting leaf keeps the controller in SC_CTRL_WAIT_LEAF or SC_CTRL_STOP,
  // and a REP leaf also in SC_CTRL_RUN while its chunks issue
  assign walk_waits = !u_leaf.pending_q || (u_ctrl.state_q == 3'd2) || (u_ctrl.state_q == 3'd5) ||
      ((u_ctrl.state_q == 3'd1) && (u_leaf.kind_q == LEAF_REP));

  // Checked once the first round is loaded, because the leaf loads its round
  // count with that round
  assign rounds_in_order = !u_leaf.flip_leaf ||
      ((u_leaf.round_q == '0) && !u_leaf.inflight_q && !u_leaf.first_held_q) ||
      (!u_leaf.first_held_q || ((u_leaf.round_q == '0) && (u_leaf.req_round_q == '0))) &&
      ((u_leaf.req_round_q == u_leaf.round_q) ||
       ((u_leaf.req_round_q == u_leaf.round_q + 1'b1) && u_leaf.inflight_q) ||
       ((u_leaf.req_round_q + 1'b1 == u_leaf.round_q) && u_ctrl.early_q)) &&
      (u_leaf.req_round_q <= u_leaf.last_round_q);

  assign sums_before_rounds = (!(u_leaf.reduce_busy || u_leaf.sum_held_q) ||
      !u_leaf.flip_leaf || ((u_leaf.round_q == '0) && !u_leaf.inflight_q)) &&
      (!(u_leaf.reduce_busy && u_leaf.reduce_rep) || u_ctrl.early_q ||
       (u_leaf.pending_q && (u_leaf.kind_q == LEAF_REP))) &&
      (!(u_leaf.pending_q && (u_leaf.kind_q == LEAF_REP) && u_leaf.reduce_busy) || u_leaf.reduce_rep);

  // The order finds a rank a cycle, two for every round of two cycles
  assign ranks_due = 5'(2 * u_leaf.round_q) + 5'(u_leaf.spc) + 5'd2;
  assign ranks_ahead = !u_leaf.flip_leaf ||
      (u_leaf.u_order.need_q == ((u_leaf.log_q >= 4'd3) ? 4'(L) : 4'(1 << u_leaf.log_q))) &&
      (!u_leaf.inflight_q || (5'(u_leaf.ranked) >= ranks_due) ||
       (u_leaf.ranked == u_leaf.u_order.need_q)) &&
      (!u_leaf.first_held_q || (u_leaf.ranked >= 4'(u_leaf.spc) + 4'd1) ||
       (u_leaf.ranked == u_leaf.u_order.need_q));

  // Requests and the model of bng_list
  assign held_taken = !(u_leaf.sum_held_q || u_leaf.first_held_q) || !list_busy_q;
  assign no_step_selecting = !u_leaf.pending_q || !step_valid || (u_leaf.kind_q == LEAF_REP);
  assign select_answers = (u_leaf.inflight_q == list_busy_q) &&
      (!u_leaf.inflight_q || u_leaf.pending_q) && (!u_leaf.first_held_q || u_leaf.flip_leaf);
  assign held_when_valid = !(u_leaf.sum_held_q && u_leaf.first_held_q) &&
      (!(u_leaf.sum_held_q || u_leaf.first_held_q) || req_valid) &&
      (!(req_valid && req.chain) || u_leaf.inflight_q) &&
      (!(req_valid && u_leaf.inflight_q) || (chained && sort_second_q));
  assign ranks_bounded = (u_leaf.u_order.count_q <= u_leaf.u_order.need_q) &&
      (u_leaf.u_order.need_q <= 4'(L));

  // Decode boundaries and the checker's counts
  assign idle_between_decodes = !((u_ctrl.state_q == 3'd0) || (u_ctrl.state_q == 3'd6)) ||
      (leaf_idle && !list_busy_q);
  assign stop_is_early = (u_ctrl.state_q != 3'd5) || u_ctrl.early_q;
  assign rounds_follow_leaf = u_leaf.pending_q ? (rounds == 3'(u_leaf.round_q)) :
      (u_ctrl.early_q || (rounds == '0));
  assign pipe_ordered = !(sort_first_q && sort_second_q) &&
      ((sort_first_q || sort_second_q) == list_busy_q);
  assign go_spaced = !select_go || (!leaf_valid && !dec_start &&
      (gap >= 5'(2 * (rounds + 3'(sel_valid)) + 2)));
  assign first_spaced = !sort_first_q || (busy && !sel_valid && (gap >= 5'(2 * rounds + 3)));

  always_comb begin
    if (rst_ni && booted_q) begin
      HelperLeafConsistent : assert (leaf_consistent);
      HelperCtrlConsistent : assert (ctrl_consistent);
      HelperHeldTaken : assert (held_taken);
      HelperRepPending : assert (rep_pending);
      HelperWalkWaits : assert (walk_waits);
      HelperRoundsInOrder : assert (rounds_in_order);
      HelperSumsBeforeRounds : assert (sums_before_rounds);
      HelperRanksAhead : assert (ranks_ahead);
      HelperNoStepSelecting : assert (no_step_selecting);
      HelperSelectAnswers : assert (select_answers);
      HelperHeldWhenValid : assert (held_when_valid);
      HelperRanksBounded : assert (ranks_bounded);
      HelperIdleBetweenDecodes : assert (idle_between_decodes);
      HelperStopIsEarly : assert (stop_is_early);
      HelperRoundsFollowLeaf : assert (rounds_follow_leaf);
      HelperPipeOrdered : assert (pipe_ordered);
      HelperGoSpaced : assert (go_spaced);
      HelperFirstSpaced : assert (first_spaced);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

  // A single bit at exactly the proved spacing, and a wide RATE1 leaf one
  // cycle behind it, its first offer coming a cycle later than a single bit's
  logic bit_at_spacing;
  logic wide_at_spacing;

  assign bit_at_spacing = leaf_valid && (leaf_info.count == LEAF_INFO_W'(1)) &&
      (u_fv_crc_walk.gap_q == 5'd4);
  assign wide_at_spacing = leaf_valid && (leaf_info.count >= LEAF_INFO_W'(L)) &&
      (u_fv_crc_walk.gap_q == 5'(2 * (L - 1) + 3));

  always_comb begin
    if (rst_ni && booted_q) begin
      BitLeafAtSpacing : cover (bit_at_spacing);
      WideLeafAtSpacing : cover (wide_at_spacing);
    end
  end

endmodule

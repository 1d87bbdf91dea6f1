// ============================================================================
// fv_sc_leaf.sv : formal harness of the leaf request register
// ============================================================================

module fv_sc_leaf
  import bng_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     dec_start_i,
    input logic                                     dec_end_i,
    input logic                                     kill_i,
    input logic                                     step_valid_i,
    input logic                                     step_first_i,
    input logic                                     step_last_i,
    input logic                                     step_leaf_i,
    input leaf_kind_e                               step_kind_i,
    input logic       [LOG_N_W-1:0]                 step_stage_i,
    input logic       [LOG_N_W-1:0]                 leaf_level_i,
    input logic                                     leaf_final_i,
    input llr_t       [      L-1:0][LANE_ELEMS-1:0] child_llr_i,
    input logic       [      L-1:0]                 active_i,
    input logic       [      L-1:0][    SLOT_W-1:0] sel_parent_i,
    input logic       [      L-1:0]                 sel_choice_i
);

  // ==========================================================================
  // Leaf under test
  // ==========================================================================

  logic stop;
  logic leaf_ready;
  logic leaf_idle;
  logic leaf_done;
  logic req_valid;
  list_req_t req;
  logic req_ready;
  logic sel_valid;
  logic leaf_valid;
  leaf_info_t leaf_info;
  logic psum_we;
  logic [LOG_N_W-1:0] psum_leaf_log;
  logic [LOG_N_W-1:0] psum_level;
  logic [L-1:0][LEAF_INFO_MAX-1:0] psum_x;

  bng_sc_leaf u_leaf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_start_i     (dec_start_i),
      .step_valid_i    (step_valid_i),
      .step_first_i    (step_first_i),
      .step_last_i     (step_last_i),
      .step_leaf_i     (step_leaf_i),
      .step_kind_i     (step_kind_i),
      .step_stage_i    (step_stage_i),
      .leaf_level_i    (leaf_level_i),
      .leaf_final_i    (leaf_final_i),
      .child_llr_i     (child_llr_i),
      .active_i        (active_i),
      .sel_valid_i     (sel_valid),
      .sel_parent_i    (sel_parent_i),
      .sel_choice_i    (sel_choice_i),
      .leaf_ready_o    (leaf_ready),
      .leaf_idle_o     (leaf_idle),
      .leaf_done_o     (leaf_done),
      .stop_i          (stop),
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
      .dec_start_i(dec_start_i),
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
  // Walk controller
  // ==========================================================================

  // bng_sc_ctrl as the leaf sees it. A node issues its chunks back to back,
  // a leaf starts only when the leaf is ready, and after the last step of a
  // selecting leaf the walk waits for leaf_done. Once every path is flagged
  // (kill_i) the stop is held to the end of the decode and no new node
  // starts. The decode ends only with the leaf idle.
  logic running_q;
  logic stopped_q;
  logic waiting_q;
  logic open_q;
  logic open_leaf_q;
  leaf_kind_e open_kind_q;
  logic [LOG_N_W-1:0] open_stage_q;

  assign stop = running_q && (kill_i || stopped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      stopped_q <= 1'b0;
      waiting_q <= 1'b0;
      open_q    <= 1'b0;
    end else begin
      if (dec_start_i) begin
        running_q <= 1'b1;
      end else if (dec_end_i) begin
        running_q <= 1'b0;
      end

      if (dec_start_i) begin
        stopped_q <= 1'b0;
      end else if (stop) begin
        stopped_q <= 1'b1;
      end

      if (dec_start_i) begin
        waiting_q <= 1'b0;
      end else if (step_valid_i && step_leaf_i && step_last_i && (step_kind_i != LEAF_RATE0)) begin
        waiting_q <= 1'b1;
      end else if (leaf_done) begin
        waiting_q <= 1'b0;
      end

      if (step_valid_i) begin
        open_q <= !step_last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      open_leaf_q  <= step_leaf_i;
      open_kind_q  <= step_kind_i;
      open_stage_q <= step_stage_i;
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // The initial value marks the first cycle of a proof, which starts in reset
  logic booted_q = 1'b0;

  always_ff @(posedge clk_i) begin
    booted_q <= 1'b1;
  end

  logic flip_kind;
  logic kind_known;
  logic start_when_idle;
  logic end_when_idle;
  logic steps_in_decode;
  logic chunks_back_to_back;
  logic node_starts_first;
  logic no_node_after_stop;
  logic leaf_when_ready;
  logic stage_in_range;
  logic flip_leaf_size;
  logic bit_leaf_size;
  logic rep_leaf_size;
  logic active_from_zero;

  assign flip_kind = step_kind_i inside {LEAF_RATE1, LEAF_SPC};
  assign kind_known = step_kind_i inside {LEAF_RATE0, LEAF_BIT, LEAF_REP, LEAF_RATE1, LEAF_SPC};
  assign start_when_idle = !dec_start_i || (!running_q && leaf_idle && !open_q);
  assign end_when_idle = !dec_end_i || (running_q && leaf_idle && !open_q && !dec_start_i);
  assign steps_in_decode = !step_valid_i || (running_q && !waiting_q && !dec_start_i);
  assign chunks_back_to_back = !open_q || (step_valid_i && !step_first_i &&
      (step_leaf_i == open_leaf_q) && (step_kind_i == open_kind_q) &&
      (step_stage_i == open_stage_q));
  assign node_starts_first = !step_valid_i || open_q || step_first_i;
  assign no_node_after_stop = !(step_valid_i && step_first_i && stop);
  assign leaf_when_ready = !(step_valid_i && step_leaf_i && step_first_i) || leaf_ready;
  assign stage_in_range = !step_valid_i || ((step_stage_i >= 4'd1) && (step_stage_i <= 4'd9));
  assign flip_leaf_size = !(step_valid_i && step_leaf_i && flip_kind) ||
      (step_first_i && step_last_i && (step_stage_i >= 4'd2) && (step_stage_i <= 4'd6));
  assign bit_leaf_size = !(step_valid_i && step_leaf_i && (step_kind_i == LEAF_BIT)) ||
      (step_first_i && step_last_i && (step_stage_i == 4'd1));
  assign rep_leaf_size = !(step_valid_i && step_leaf_i && (step_kind_i == LEAF_REP)) ||
      (step_stage_i >= 4'd2);
  assign active_from_zero = active_i[0] && ((active_i & (active_i + 1'b1)) == '0);

  always_comb begin
    if (!booted_q) begin
      StartInReset : assume (!rst_ni);
    end
    if (rst_ni) begin
      KindKnown : assume (kind_known);
      StartWhenIdle : assume (start_when_idle);
      EndWhenIdle : assume (end_when_idle);
      StepsInDecode : assume (steps_in_decode);
      ChunksBackToBack : assume (chunks_back_to_back);
      NodeStartsFirst : assume (node_starts_first);
      NoNodeAfterStop : assume (no_node_after_stop);
      LeafWhenReady : assume (leaf_when_ready);
      StageInRange : assume (stage_in_range);
      FlipLeafSize : assume (flip_leaf_size);
      BitLeafSize : assume (bit_leaf_size);
      RepLeafSize : assume (rep_leaf_size);
      ActiveFromSlotZero : assume (active_from_zero);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Each of these is also a concurrent assertion of bng_sc_leaf or bng_list
  logic chain_taken;
  logic chain_in_flight;
  logic sum_taken;
  logic first_taken;
  logic one_load;
  logic not_overwritten;
  logic no_late_round;
  logic no_flip_stall;
  logic ranks_in_time;
  logic answers_leaf;
  logic no_step_selecting;

  assign chain_taken = !(req_valid && req.chain) || req_ready;
  assign chain_in_flight = !(req_valid && chained) || list_busy_q;
  assign sum_taken = !(req_valid && u_leaf.sum_held_q) || req_ready;
  assign first_taken = !(req_valid && u_leaf.first_held_q) || req_ready;
  assign one_load = (u_leaf.loads <= 3'd1);
  assign not_overwritten = !(u_leaf.load_bit || u_leaf.load_sum || u_leaf.load_first) ||
      !u_leaf.req_valid_q || u_leaf.accept;
  assign no_late_round = !u_leaf.late_round;
  assign no_flip_stall = !u_leaf.flip_stalled;
  assign ranks_in_time = !(u_leaf.leaf_bcast && u_leaf.flip_leaf) ||
      (u_leaf.ranked > u_leaf.rank_now);
  assign answers_leaf = !sel_valid || (u_leaf.pending_q && u_leaf.inflight_q);
  assign no_step_selecting = !u_leaf.pending_q || !step_valid_i || (u_leaf.kind_q == LEAF_REP);

  always_comb begin
    if (rst_ni && booted_q) begin
      ChainTakenWhenOffered : assert (chain_taken);
      ChainOnlyInFlight : assert (chain_in_flight);
      SumTakenWhenOffered : assert (sum_taken);
      FirstTakenWhenOffered : assert (first_taken);
      OneLoadPerCycle : assert (one_load);
      ReqNotOverwritten : assert (not_overwritten);
      NoLateRound : assert (no_late_round);
      NoFlipStall : assert (no_flip_stall);
      RanksInTime : assert (ranks_in_time);
      SelectAnswersLeaf : assert (answers_leaf);
      NoStepWhileSelecting : assert (no_step_selecting);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

  logic rate1_largest_done;
  logic spc_largest_done;
  logic first_as_add_leaves;
  logic chain_accepted;
  logic flip_abandoned;

  assign rate1_largest_done = leaf_done && (u_leaf.kind_q == LEAF_RATE1) && (u_leaf.log_q == 4'd5);
  assign spc_largest_done = leaf_done && (u_leaf.kind_q == LEAF_SPC) && (u_leaf.log_q == 4'd5);
  assign first_as_add_leaves = u_leaf.load_first && u_leaf.req_valid_q;
  assign chain_accepted = req_valid && req.chain && req_ready;
  assign flip_abandoned = u_leaf.abandon && u_leaf.flip_leaf && (u_leaf.round_q != '0);

  always_comb begin
    if (rst_ni && booted_q) begin
      Rate1LargestDone : cover (rate1_largest_done);
      SpcLargestDone : cover (spc_largest_done);
      FirstAsAddLeaves : cover (first_as_add_leaves);
      ChainAccepted : cover (chain_accepted);
      FlipAbandoned : cover (flip_abandoned);
    end
  end

endmodule

// ============================================================================
// bng_list.sv : path metrics, list selection and partial sums
// ============================================================================

`include "bng_assert.svh"

module bng_list
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW  = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned NumCand = 2 * L,
    localparam int unsigned SrcW    = LOG_L + 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        dec_start_i,
    input  logic                                        list_req_valid_i,
    input  list_req_t                                   list_req_i,
    output logic                                        list_req_ready_o,
    output logic                                        sel_valid_o,
    output sel_bcast_t                                  sel_o,
    input  logic                                        psum_we_i,
    input  logic       [LOG_N_W-1:0]                    psum_leaf_log_i,
    input  logic       [LOG_N_W-1:0]                    psum_level_i,
    input  logic       [      L-1:0][LEAF_INFO_MAX-1:0] psum_x_i,
    input  logic       [LOG_N_W-1:0]                    psum_rd_stage_i,
    input  logic       [ ChunkW-1:0]                    psum_rd_chunk_i,
    output logic       [      L-1:0][   LANE_ELEMS-1:0] psum_rd_o,
    output metric_t    [      L-1:0]                    metrics_o,
    output logic       [      L-1:0]                    active_o,
    output logic                                        trace_valid_o,
    output sel_bcast_t                                  trace_sel_o,
    output metric_t    [      L-1:0]                    trace_metrics_o
);

  metric_t [L-1:0] metric_q;
  metric_t [L-1:0] metric_d;
  logic [L-1:0] active_q;
  logic [L-1:0] active_d;
  logic busy_q;
  logic sort_valid;

  logic chained;
  logic accept;
  logic select_go;
  logic add_go;

  // A round is in flight from acceptance to broadcast. A chained request is
  // taken only in the broadcast cycle, and the chain bit of an ADD is ignored.
  assign chained          = list_req_i.chain && (list_req_i.op == LIST_OP_SELECT);
  assign list_req_ready_o = chained ? sort_valid : !busy_q;
  assign accept           = list_req_valid_i && list_req_ready_o;
  assign select_go        = accept && (list_req_i.op == LIST_OP_SELECT);
  assign add_go           = accept && (list_req_i.op == LIST_OP_ADD);

  // ==========================================================================
  // Candidates and selection network
  // ==========================================================================

  // Candidate 2p + c is slot p with choice c, so index order is the tie rule.
  // Only a chained request can be taken in the broadcast cycle, so sort_valid
  // picks the sources and the request's late fields stay off the select.
  // Chained candidates start from the survivors before renormalization, which
  // shifts every candidate alike and keeps the subtract off this path.
  metric_t [NumCand-1:0] cand_metric;
  logic [NumCand-1:0] cand_valid;
  metric_t [L-1:0] base_metric;
  logic [L-1:0] base_active;
  metric_t [L-1:0] base_delta0;
  metric_t [L-1:0] base_delta1;
  metric_t [L-1:0] surv_metric;
  logic [L-1:0][SrcW-1:0] surv_src;
  logic [L-1:0] surv_valid;

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      if (sort_valid) begin
        base_metric[p] = surv_metric[p];
        base_active[p] = surv_valid[p];
        base_delta0[p] = list_req_i.delta0[surv_src[p]];
        base_delta1[p] = list_req_i.delta1[surv_src[p]];
      end else begin
        base_metric[p] = metric_q[p];
        base_active[p] = active_q[p];
        base_delta0[p] = list_req_i.delta0[p];
        base_delta1[p] = list_req_i.delta1[p];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      cand_metric[2*p]   = base_metric[p] + base_delta0[p];
      cand_metric[2*p+1] = base_metric[p] + base_delta1[p];
      cand_valid[2*p]    = base_active[p];
      cand_valid[2*p+1]  = base_active[p];
    end
  end

  bng_list_sort u_sort (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (select_go),
      .cand_metric_i(cand_metric),
      .cand_valid_i (cand_valid),
      .out_valid_o  (sort_valid),
      .surv_metric_o(surv_metric),
      .surv_src_o   (surv_src),
      .surv_valid_o (surv_valid)
  );

  // ==========================================================================
  // Broadcast and renormalization
  // ==========================================================================

  metric_t [L-1:0] renorm;

  always_comb begin
    sel_o = '0;
    for (int unsigned i = 0; i < L; i++) begin
      sel_o.active[i] = surv_valid[i];
      sel_o.parent[i] = surv_src[i][SrcW-1:1];
      sel_o.choice[i] = surv_src[i][0];
      renorm[i]       = surv_valid[i] ? (surv_metric[i] - surv_metric[0]) : '0;
    end
  end

  assign sel_valid_o = sort_valid;

  always_comb begin
    metric_d = metric_q;
    active_d = active_q;
    if (dec_start_i) begin
      metric_d = '0;
      active_d = L'(1);
    end else if (sort_valid) begin
      metric_d = renorm;
      active_d = surv_valid;
    end else if (add_go) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (active_q[p]) begin
          metric_d[p] = metric_q[p] + list_req_i.delta0[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_q <= '0;
      active_q <= '0;
      busy_q   <= 1'b0;
    end else begin
      metric_q <= metric_d;
      active_q <= active_d;
      if (dec_start_i) begin
        busy_q <= 1'b0;
      end else if (select_go) begin
        busy_q <= 1'b1;
      end else if (sort_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign metrics_o = metric_q;
  assign active_o  = active_q;

  // ==========================================================================
  // Partial sums
  // ==========================================================================

  bng_psum u_psum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sel_valid_i(sort_valid),
      .parent_i   (sel_o.parent),
      .we_i       (psum_we_i),
      .leaf_log_i (psum_leaf_log_i),
      .level_i    (psum_level_i),
      .x_i        (psum_x_i),
      .rd_stage_i (psum_rd_stage_i),
      .rd_chunk_i (psum_rd_chunk_i),
      .rd_o       (psum_rd_o)
  );

  // ==========================================================================
  // Trace
  // ==========================================================================

  logic trace_valid_q;
  sel_bcast_t trace_sel_q;
  metric_t [L-1:0] trace_metrics_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_valid_q <= 1'b0;
    end else begin
      trace_valid_q <= sort_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sort_valid) begin
      trace_sel_q     <= sel_o;
      trace_metrics_q <= renorm;
    end
  end

  assign trace_valid_o   = trace_valid_q;
  assign trace_sel_o     = trace_sel_q;
  assign trace_metrics_o = trace_metrics_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef BNG_ASSERT_ON
  logic [L-1:0] over_bound;
  logic [L-1:0] surv_over_bound;
  logic [NumCand-1:0] cand_over_bound;
  logic [L-1:0] add_over_bound;
  logic [L-1:0] unsorted;
  logic [NumCand-1:0] delta_used;
  logic [NumCand-1:0] unused_delta_set;
  int unsigned surv_count;
  int unsigned flight_count;
  logic [L-1:0] flight_active_q;

  // Bounds are checked on 32-bit sums, so a wrapped 16-bit add still fails
  always_comb begin
    surv_count = 0;
    unsorted   = '0;
    delta_used = '0;
    for (int unsigned p = 0; p < L; p++) begin
      over_bound[p] = active_q[p] && (int'(metric_q[p]) > METRIC_BOUND);
      surv_over_bound[p] = surv_valid[p] && (int'(surv_metric[p]) > METRIC_BOUND);
      add_over_bound[p] = active_q[p] &&
          ((int'(metric_q[p]) + int'(list_req_i.delta0[p])) > METRIC_BOUND);
      cand_over_bound[2*p] = base_active[p] &&
          ((int'(base_metric[p]) + int'(base_delta0[p])) > METRIC_BOUND);
      cand_over_bound[2*p+1] = base_active[p] &&
          ((int'(base_metric[p]) + int'(base_delta1[p])) > METRIC_BOUND);
      surv_count += int'(surv_valid[p]);
    end

    // A chained request may give deltas for every candidate of the round in
    // flight, because it can be offered before the survivors are known.
    flight_count = $countones(flight_active_q);
    for (int unsigned p = 0; p < L; p++) begin
      if (sort_valid) begin
        delta_used[2*p]   = flight_active_q[p];
        delta_used[2*p+1] = flight_active_q[p];
      end else begin
        delta_used[p] = active_q[p];
      end
    end
    for (int unsigned p = 1; p < L; p++) begin
      unsorted[p] = surv_valid[p] && (surv_metric[p] < surv_metric[p-1]);
    end
    for (int unsigned e = 0; e < NumCand; e++) begin
      unused_delta_set[e] = !delta_used[e] &&
          ((list_req_i.delta0[e] != '0) || (list_req_i.delta1[e] != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_active_q <= '0;
    end else if (select_go) begin
      flight_active_q <= base_active;
    end
  end
`endif

  // Request handshake
  `BNG_ASSERT_STABLE(ReqStable, list_req_valid_i, list_req_ready_o, list_req_i)
  `BNG_ASSERT(RequestOpKnown,
              list_req_valid_i |-> (list_req_i.op inside {LIST_OP_ADD, LIST_OP_SELECT}))
  `BNG_ASSERT(ChainOnlyInFlight, (list_req_valid_i && chained) |-> busy_q)
  `BNG_ASSERT(UnusedDeltasZero, select_go |-> (unused_delta_set == '0))
  `BNG_ASSERT(SelectNeedsActive, select_go |-> base_active[0])
  `BNG_ASSERT(NoStartWhileSelecting, dec_start_i |-> !busy_q)

  // Metric bounds
  `BNG_ASSERT(MetricBound, over_bound == '0)
  `BNG_ASSERT(SurvivorBound, sort_valid |-> (surv_over_bound == '0))
  `BNG_ASSERT(CandidateBound, select_go |-> (cand_over_bound == '0))
  `BNG_ASSERT(AddBound, add_go |-> (add_over_bound == '0))
  `BNG_ASSERT(BestIsZero, sort_valid |=> (metric_q[0] == '0))

  // Rounds
  `BNG_ASSERT(SortAnswersRequest, sort_valid |-> busy_q)
  `BNG_ASSERT(BroadcastTwoAfterSelect, select_go |=> !sort_valid ##1 sort_valid)
  `BNG_ASSERT(SurvivorCount,
              sort_valid |-> (surv_count == ((2 * flight_count < L) ? 2 * flight_count : L)))
  `BNG_ASSERT(SurvivorsSorted, sort_valid |-> (unsorted == '0))
  `BNG_ASSERT(ActiveFromSlotZero, (active_q & (active_q + 1'b1)) == '0)
  `BNG_ASSERT_KNOWN(SelValidKnown, sel_valid_o)
  `BNG_ASSERT_KNOWN(ReadyKnown, list_req_ready_o)

endmodule

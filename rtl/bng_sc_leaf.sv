// ============================================================================
// bng_sc_leaf.sv : leaf processors and list requests
// ============================================================================

`include "bng_assert.svh"

module bng_sc_leaf
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog  = $clog2(LANE_ELEMS),
    localparam int unsigned PenaltyW = LLR_W - 1 + ElemLog
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         dec_start_i,
    input  logic                                         step_valid_i,
    input  logic                                         step_first_i,
    input  logic                                         step_last_i,
    input  logic                                         step_leaf_i,
    input  node_label_e                                  step_label_i,
    input  logic        [LOG_N_W-1:0]                    step_stage_i,
    input  logic        [LOG_N_W-1:0]                    leaf_level_i,
    input  logic                                         leaf_final_i,
    input  llr_t        [      L-1:0][   LANE_ELEMS-1:0] child_llr_i,
    input  logic        [      L-1:0]                    active_i,
    input  logic                                         sel_valid_i,
    input  logic        [      L-1:0]                    sel_choice_i,
    output logic                                         leaf_ready_o,
    output logic                                         leaf_idle_o,
    output logic                                         list_req_valid_o,
    output list_req_t                                    list_req_o,
    input  logic                                         list_req_ready_i,
    output logic                                         leaf_valid_o,
    output leaf_info_t                                   leaf_o,
    output logic                                         psum_we_o,
    output logic        [LOG_N_W-1:0]                    psum_leaf_log_o,
    output logic        [LOG_N_W-1:0]                    psum_level_o,
    output logic        [      L-1:0][LEAF_INFO_MAX-1:0] psum_x_o
);

  // Penalty of the LLRs that decide 1, summed as a balanced tree
  function automatic logic [PenaltyW-1:0] negative_sum(llr_t [LANE_ELEMS-1:0] llr);
    logic [PenaltyW-1:0] part[LANE_ELEMS];
    for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
      part[e] = llr[e][LLR_W-1] ? PenaltyW'(-llr[e]) : '0;
    end
    for (int unsigned width = LANE_ELEMS / 2; width >= 1; width = width / 2) begin
      for (int unsigned e = 0; e < width; e++) begin
        part[e] = part[2*e] + part[2*e+1];
      end
    end
    return part[0];
  endfunction

  logic [LOG_N_W-1:0] child_log;
  logic rate0_step;
  logic bit_step;

  assign child_log  = step_stage_i - 1'b1;
  assign rate0_step = step_valid_i && step_leaf_i && (step_label_i == LABEL_RATE0);
  assign bit_step   = step_valid_i && step_leaf_i && (step_label_i != LABEL_RATE0);

  // ==========================================================================
  // RATE0 reduction
  // ==========================================================================

  llr_t [L-1:0][LANE_ELEMS-1:0] capture_q;
  llr_t [L-1:0][LANE_ELEMS-1:0] capture_d;
  logic capture_valid_q;
  logic capture_first_q;
  logic capture_last_q;
  metric_t [L-1:0] penalty_q;
  metric_t [L-1:0] penalty_d;

  // Entries past a small leaf and inactive lanes add nothing
  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
        capture_d[k][e] = (active_i[k] && ((e >> child_log) == 0)) ? child_llr_i[k][e] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rate0_step) begin
      capture_q <= capture_d;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      penalty_d[k] = (capture_first_q ? '0 : penalty_q[k]) + METRIC_W'(negative_sum(capture_q[k]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      penalty_q <= penalty_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_first_q <= 1'b0;
      capture_last_q  <= 1'b0;
    end else begin
      capture_valid_q <= rate0_step;
      if (rate0_step) begin
        capture_first_q <= step_first_i;
        capture_last_q  <= step_last_i;
      end
    end
  end

  // ==========================================================================
  // Single-bit candidates
  // ==========================================================================

  list_req_t bit_req;

  always_comb begin
    bit_req    = '0;
    bit_req.op = LIST_OP_SELECT;
    for (int unsigned k = 0; k < L; k++) begin
      if (active_i[k]) begin
        if (child_llr_i[k][0][LLR_W-1]) begin
          bit_req.delta0[k] = METRIC_W'(-child_llr_i[k][0]);
        end else begin
          bit_req.delta1[k] = METRIC_W'(child_llr_i[k][0]);
        end
      end
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  list_req_t req_q;
  logic req_valid_q;
  logic add_load;

  assign add_load = capture_valid_q && capture_last_q;

  always_ff @(posedge clk_i) begin
    if (bit_step) begin
      req_q <= bit_req;
    end else if (add_load) begin
      req_q.op     <= LIST_OP_ADD;
      req_q.delta0 <= penalty_d;
      req_q.delta1 <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (bit_step || add_load) begin
      req_valid_q <= 1'b1;
    end else if (list_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign list_req_valid_o = req_valid_q;
  assign list_req_o       = req_q;

  // ==========================================================================
  // Selection answer
  // ==========================================================================

  logic pending_q;
  logic pending_final_q;
  logic [LOG_N_W-1:0] pending_level_q;
  logic bit_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_final_q <= 1'b0;
      pending_level_q <= '0;
    end else if (dec_start_i) begin
      pending_q <= 1'b0;
    end else if (bit_step) begin
      pending_q       <= 1'b1;
      pending_final_q <= leaf_final_i;
      pending_level_q <= leaf_level_i;
    end else if (sel_valid_i) begin
      pending_q <= 1'b0;
    end
  end

  assign bit_done = sel_valid_i && pending_q;

  // Decided bit in the new slot order, for the CRC and the partial sums
  always_comb begin
    leaf_o       = '0;
    leaf_o.count = LEAF_INFO_W'(1);
    leaf_o.last  = pending_final_q;
    psum_x_o     = '0;
    for (int unsigned k = 0; k < L; k++) begin
      leaf_o.u[k][0] = sel_choice_i[k];
      psum_x_o[k][0] = bit_done && sel_choice_i[k];
    end
  end

  assign leaf_valid_o = bit_done;

  // A RATE0 leaf writes its zeros with its last step, a bit with its broadcast
  always_comb begin
    psum_we_o       = 1'b0;
    psum_leaf_log_o = '0;
    psum_level_o    = pending_level_q;
    if (rate0_step && step_last_i) begin
      psum_we_o       = !leaf_final_i;
      psum_leaf_log_o = child_log;
      psum_level_o    = leaf_level_i;
    end else if (bit_done) begin
      psum_we_o = !pending_final_q;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign leaf_ready_o = !capture_valid_q && !pending_q && (!req_valid_q || list_req_ready_i);
  assign leaf_idle_o  = !capture_valid_q && !pending_q && !req_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_STABLE(ReqStable, list_req_valid_o, list_req_ready_i, list_req_o)
  `BNG_ASSERT(ReqNotOverwritten, (bit_step || add_load) |-> (!req_valid_q || list_req_ready_i))
  `BNG_ASSERT(OneLoadPerCycle, !(bit_step && add_load))
  `BNG_ASSERT(LeafStartsWhenReady, (step_valid_i && step_leaf_i && step_first_i) |-> leaf_ready_o)
  `BNG_ASSERT(SelectAnswersBit, sel_valid_i |-> pending_q)
  `BNG_ASSERT(NoStepWhileSelecting, pending_q |-> !step_valid_i)
  `BNG_ASSERT(RateZeroChunksInOrder, (rate0_step && !step_first_i) |-> $past(rate0_step))
  `BNG_ASSERT(NoPsumWriteWithBroadcast, !(rate0_step && step_last_i && bit_done))
  `BNG_ASSERT_KNOWN(ReqValidKnown, list_req_valid_o)
  `BNG_ASSERT_KNOWN(LeafValidKnown, leaf_valid_o)

endmodule

// ============================================================================
// bng_sc_leaf.sv : leaf processors and list requests
// ============================================================================

`include "bng_assert.svh"

module bng_sc_leaf
  import bng_pkg::*;
#(
    localparam int unsigned PosW    = LEAF_LOG_MAX,
    localparam int unsigned MagW    = LLR_MAG_W,
    localparam int unsigned Ranks   = L,
    localparam int unsigned RankW   = $clog2(Ranks + 1),
    localparam int unsigned RoundW  = $clog2(Ranks),
    localparam int unsigned NumCand = 2 * L
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        dec_start_i,
    input  logic                                        step_valid_i,
    input  logic                                        step_first_i,
    input  logic                                        step_last_i,
    input  logic                                        step_leaf_i,
    input  leaf_kind_e                                  step_kind_i,
    input  logic       [LOG_N_W-1:0]                    step_stage_i,
    input  logic       [LOG_N_W-1:0]                    leaf_level_i,
    input  logic                                        leaf_final_i,
    input  llr_t       [      L-1:0][   LANE_ELEMS-1:0] child_llr_i,
    input  logic       [      L-1:0]                    active_i,
    input  logic                                        sel_valid_i,
    input  logic       [      L-1:0][       SLOT_W-1:0] sel_parent_i,
    input  logic       [      L-1:0]                    sel_choice_i,
    output logic                                        leaf_ready_o,
    output logic                                        leaf_idle_o,
    output logic                                        leaf_done_o,
    input  logic                                        stop_i,
    output logic                                        list_req_valid_o,
    output list_req_t                                   list_req_o,
    input  logic                                        list_req_ready_i,
    output logic                                        leaf_valid_o,
    output leaf_info_t                                  leaf_o,
    output logic                                        psum_we_o,
    output logic       [LOG_N_W-1:0]                    psum_leaf_log_o,
    output logic       [LOG_N_W-1:0]                    psum_level_o,
    output logic       [      L-1:0][LEAF_INFO_MAX-1:0] psum_x_o
);

  // u = x G, with G the Kronecker power of [[1, 0], [1, 1]]. Bits past a
  // smaller leaf are zero and stay zero.
  function automatic logic [LEAF_MAX-1:0] polar_transform(logic [LEAF_MAX-1:0] x);
    logic [LEAF_MAX-1:0] u;
    u = x;
    for (int unsigned half = 1; half < LEAF_MAX; half = half * 2) begin
      for (int unsigned i = 0; i < LEAF_MAX; i++) begin
        if ((i & half) == 0) begin
          u[i] = u[i] ^ u[i+half];
        end
      end
    end
    return u;
  endfunction

  function automatic logic [LEAF_MAX-1:0] position(logic [PosW-1:0] pos);
    return {{(LEAF_MAX - 1) {1'b0}}, 1'b1} << pos;
  endfunction

  logic [LOG_N_W-1:0] child_log;
  logic leaf_step;
  logic leaf_start;
  logic bit_step;
  logic reduce_step;
  logic flip_step;

  assign child_log   = step_stage_i - 1'b1;
  assign leaf_step   = step_valid_i && step_leaf_i;
  assign leaf_start  = leaf_step && step_first_i && (step_kind_i != LEAF_RATE0);
  assign bit_step    = leaf_step && (step_kind_i == LEAF_BIT);
  assign reduce_step = leaf_step && (step_kind_i inside {LEAF_RATE0, LEAF_REP});
  assign flip_step   = leaf_step && (step_kind_i inside {LEAF_RATE1, LEAF_SPC});

  // ==========================================================================
  // RATE0 and REP sums
  // ==========================================================================

  logic reduce_busy;
  logic reduce_done;
  logic reduce_rep;
  metric_t [L-1:0] zeros;
  metric_t [L-1:0] ones;

  bng_sc_reduce u_reduce (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (reduce_step),
      .rep_i     (step_kind_i == LEAF_REP),
      .first_i   (step_first_i),
      .last_i    (step_last_i),
      .size_log_i(child_log),
      .llr_i     (child_llr_i),
      .active_i  (active_i),
      .busy_o    (reduce_busy),
      .done_o    (reduce_done),
      .rep_o     (reduce_rep),
      .zeros_o   (zeros),
      .ones_o    (ones)
  );

  // ==========================================================================
  // RATE1 and SPC order
  // ==========================================================================

  logic order_busy;
  logic [RankW-1:0] ranked;
  logic [L-1:0][Ranks-1:0][PosW-1:0] rank_pos;
  logic [L-1:0][Ranks-1:0][MagW-1:0] rank_mag;
  logic [L-1:0][LEAF_MAX-1:0] hard;
  logic [L-1:0] parity;

  bng_sc_order u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (flip_step),
      .size_log_i(child_log),
      .llr_i     (child_llr_i),
      .busy_o    (order_busy),
      .count_o   (ranked),
      .pos_o     (rank_pos),
      .mag_o     (rank_mag),
      .hard_o    (hard),
      .parity_o  (parity)
  );

  // ==========================================================================
  // Leaf in progress
  // ==========================================================================

  // A selecting leaf is pending from its first step to its last broadcast.
  // Round r of a RATE1 leaf flips the rank r position, and of an SPC leaf the
  // rank r + 1 position, because rank 0 carries the parity.
  logic pending_q;
  leaf_kind_e kind_q;
  logic [LOG_N_W-1:0] log_q;
  logic [LOG_N_W-1:0] level_q;
  logic final_q;
  logic [RoundW-1:0] round_q;
  logic [RoundW-1:0] last_round_q;
  logic [RoundW-1:0] last_round;
  logic spc;
  logic flip_leaf;

  assign spc       = (kind_q == LEAF_SPC);
  assign flip_leaf = pending_q && (kind_q inside {LEAF_RATE1, LEAF_SPC});

  always_comb begin
    last_round = '0;
    if (step_kind_i == LEAF_RATE1) begin
      last_round = (child_log == LOG_N_W'(1)) ? RoundW'(1) : (child_log == LOG_N_W'(2)) ? RoundW'(3) : RoundW'(6);
    end else if (step_kind_i == LEAF_SPC) begin
      last_round = (child_log == LOG_N_W'(1)) ? RoundW'(0) : (child_log == LOG_N_W'(2)) ? RoundW'(2) : RoundW'(6);
    end
  end

  // Penalty sums of two ranks fit in MagW + 1 bits, and a later rank never
  // falls below rank 0
  function automatic metric_t mag_sum(logic [MagW-1:0] a, logic [MagW-1:0] b);
    return METRIC_W'({1'b0, a} + {1'b0, b});
  endfunction

  function automatic metric_t mag_diff(logic [MagW-1:0] a, logic [MagW-1:0] b);
    return METRIC_W'(a - b);
  endfunction

  function automatic logic [RankW-1:0] rank_of(logic [RoundW-1:0] round, logic is_spc);
    return RankW'(round) + RankW'(is_spc);
  endfunction

  logic leaf_bcast;
  logic last_bcast;
  logic abandon;

  assign leaf_bcast = sel_valid_i && pending_q;
  assign last_bcast = leaf_bcast && (round_q == last_round_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      kind_q       <= LEAF_BIT;
      log_q        <= '0;
      level_q      <= '0;
      final_q      <= 1'b0;
      round_q      <= '0;
      last_round_q <= '0;
    end else if (dec_start_i) begin
      pending_q <= 1'b0;
    end else if (leaf_start) begin
      pending_q    <= 1'b1;
      kind_q       <= step_kind_i;
      log_q        <= child_log;
      level_q      <= leaf_level_i;
      final_q      <= leaf_final_i;
      round_q      <= '0;
      last_round_q <= last_round;
    end else if (last_bcast || abandon) begin
      pending_q <= 1'b0;
    end else if (leaf_bcast) begin
      round_q <= round_q + 1'b1;
    end
  end

  // ==========================================================================
  // Slot state of RATE1 and SPC leaves
  // ==========================================================================

  // Every descendant of a path inside the leaf shares that path's LLRs and
  // order, so a slot keeps the lane it came from (origin), the positions it
  // flipped against the hard decisions of that lane, and the parity of its
  // flips.
  logic [L-1:0][SLOT_W-1:0] origin_q;
  logic [L-1:0][LEAF_MAX-1:0] flips_q;
  logic [L-1:0] odd_q;

  logic [L-1:0][MagW-1:0] slot_next;  // rank of the round after the one in flight
  logic [L-1:0][MagW-1:0] slot_first;  // rank 0
  logic [L-1:0][PosW-1:0] slot_pos;
  logic [L-1:0][PosW-1:0] slot_first_pos;
  logic [L-1:0] gamma;
  logic [RankW-1:0] rank_now;
  logic [RankW-1:0] rank_next;
  logic [RoundW-1:0] req_round_q;

  assign rank_now  = rank_of(round_q, spc);
  assign rank_next = rank_of(req_round_q + 1'b1, spc);

  // Ranks are picked per lane first, then each slot reads its origin lane
  logic [L-1:0][MagW-1:0] lane_next;
  logic [L-1:0][PosW-1:0] lane_pos;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      lane_next[k] = rank_mag[k][rank_next[RankW-2:0]];
      lane_pos[k]  = rank_pos[k][rank_now[RankW-2:0]];
    end
    for (int unsigned p = 0; p < L; p++) begin
      slot_next[p]      = lane_next[origin_q[p]];
      slot_first[p]     = rank_mag[origin_q[p]][0];
      slot_pos[p]       = lane_pos[origin_q[p]];
      slot_first_pos[p] = rank_pos[origin_q[p]][0];
      gamma[p]          = parity[origin_q[p]] ^ odd_q[p];
    end
  end


  // Candidate 2p + c of the round in flight, registered between broadcasts.
  // u = x G is formed here for every candidate rather than after the last
  // broadcast, so the broadcast only selects it on its way to bng_crc.
  logic [NumCand-1:0][LEAF_MAX-1:0] cand_flips_d;
  logic [NumCand-1:0][LEAF_MAX-1:0] cand_flips_q;
  logic [NumCand-1:0][LEAF_MAX-1:0] cand_x_d;
  logic [NumCand-1:0][LEAF_MAX-1:0] cand_x_q;
  logic [NumCand-1:0][LEAF_MAX-1:0] cand_u_q;

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        cand_flips_d[2*p+c] = flips_q[p] ^ (c[0] ? position(slot_pos[p]) : '0);
        cand_x_d[2*p+c] = hard[origin_q[p]] ^ cand_flips_d[2*p+c] ^
            ((spc && (gamma[p] ^ c[0])) ? position(slot_first_pos[p]) : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flip_leaf) begin
      cand_flips_q <= cand_flips_d;
      cand_x_q     <= cand_x_d;
      for (int unsigned i = 0; i < NumCand; i++) begin
        cand_u_q[i] <= polar_transform(cand_x_d[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= '0;
      flips_q  <= '0;
      odd_q    <= '0;
    end else if (flip_step) begin
      for (int unsigned k = 0; k < L; k++) begin
        origin_q[k] <= SLOT_W'(k);
      end
      flips_q <= '0;
      odd_q   <= '0;
    end else if (leaf_bcast) begin
      for (int unsigned i = 0; i < L; i++) begin
        origin_q[i] <= origin_q[sel_parent_i[i]];
        flips_q[i]  <= cand_flips_q[{sel_parent_i[i], sel_choice_i[i]}];
        odd_q[i]    <= odd_q[sel_parent_i[i]] ^ sel_choice_i[i];
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  list_req_t req_q;
  logic req_valid_q;
  logic sum_held_q;
  logic first_held_q;
  logic [L-1:0] first_active_q;
  logic accept;
  logic accept_q;
  logic inflight_q;

  assign accept = req_valid_q && list_req_ready_i;

  // Single bit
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

  // RATE0 adds its penalty, REP selects between all zeros and all ones
  list_req_t sum_req;

  always_comb begin
    sum_req    = '0;
    sum_req.op = req_q.op;
    for (int unsigned k = 0; k < L; k++) begin
      sum_req.delta0[k] = zeros[k];
      sum_req.delta1[k] = (req_q.op == LIST_OP_SELECT) ? ones[k] : '0;
    end
  end

  // Every slot is still its own origin in the first flip round. The first
  // SPC round carries the parity penalty in both deltas, which gives the same
  // metrics as adding it before the round.
  list_req_t first_req;

  always_comb begin
    first_req    = '0;
    first_req.op = LIST_OP_SELECT;
    for (int unsigned p = 0; p < L; p++) begin
      if (first_active_q[p]) begin
        if (!spc) begin
          first_req.delta1[p] = METRIC_W'(rank_mag[p][0]);
        end else if (!parity[p]) begin
          first_req.delta1[p] = mag_sum(rank_mag[p][1], rank_mag[p][0]);
        end else begin
          first_req.delta0[p] = METRIC_W'(rank_mag[p][0]);
          first_req.delta1[p] = METRIC_W'(rank_mag[p][1]);
        end
      end
    end
  end

  // Chained flip round, per candidate 2p + c of the round in flight
  list_req_t chain_req;

  always_comb begin
    chain_req       = '0;
    chain_req.op    = LIST_OP_SELECT;
    chain_req.chain = 1'b1;
    for (int unsigned p = 0; p < L; p++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (active_i[p]) begin
          if (!spc) begin
            chain_req.delta1[2*p+c] = METRIC_W'(slot_next[p]);
          end else if (!(gamma[p] ^ c[0])) begin
            chain_req.delta1[2*p+c] = mag_sum(slot_next[p], slot_first[p]);
          end else begin
            chain_req.delta1[2*p+c] = mag_diff(slot_next[p], slot_first[p]);
          end
        end
      end
    end
  end

  logic load_bit;
  logic load_sum;
  logic load_first;
  logic load_chain;
  logic flip_free;

  // The register frees up when it is empty or an ADD leaves it
  assign flip_free = flip_leaf && !inflight_q && !sel_valid_i &&
      (!req_valid_q || (accept && (req_q.op == LIST_OP_ADD)));
  assign load_bit = bit_step && !stop_i;
  assign load_sum = reduce_done && !stop_i;
  assign load_first = flip_free && !stop_i && (round_q == '0) && order_busy && (ranked == rank_now);
  assign load_chain = flip_leaf && !stop_i && accept_q && (req_round_q != last_round_q) &&
      (ranked > rank_next);

  // Once every path is flagged the leaf offers no new round, and it ends
  // without writing x or u when nothing is left in flight.
  assign abandon = pending_q && stop_i && !req_valid_q && !inflight_q;

  // A sum or a first flip round is loaded as its operation alone, in the
  // cycle that bng_sc_reduce or bng_sc_order registers its sums or its rank.
  // Its deltas are read from those registers while it is offered, which is
  // only the next cycle, because no round is in flight then.
  list_req_t head_req;

  always_comb begin
    head_req    = '0;
    head_req.op = (load_sum && !reduce_rep) ? LIST_OP_ADD : LIST_OP_SELECT;
  end

  always_ff @(posedge clk_i) begin
    if (load_bit) begin
      req_q <= bit_req;
    end else if (load_sum || load_first) begin
      req_q <= head_req;
    end else if (load_chain) begin
      req_q <= chain_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      sum_held_q     <= 1'b0;
      first_held_q   <= 1'b0;
      first_active_q <= '0;
      req_round_q    <= '0;
      accept_q       <= 1'b0;
      inflight_q     <= 1'b0;
    end else begin
      accept_q <= accept && (req_q.op == LIST_OP_SELECT);

      if (load_bit || load_sum || load_first || load_chain) begin
        req_valid_q  <= 1'b1;
        sum_held_q   <= load_sum;
        first_held_q <= load_first;
      end else if (accept) begin
        req_valid_q  <= 1'b0;
        sum_held_q   <= 1'b0;
        first_held_q <= 1'b0;
      end

      if (load_first) begin
        first_active_q <= active_i;
        req_round_q    <= '0;
      end else if (load_chain) begin
        req_round_q <= req_round_q + 1'b1;
      end

      if (accept && (req_q.op == LIST_OP_SELECT)) begin
        inflight_q <= 1'b1;
      end else if (sel_valid_i) begin
        inflight_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (sum_held_q) begin
      list_req_o = sum_req;
    end else if (first_held_q) begin
      list_req_o = first_req;
    end else begin
      list_req_o = req_q;
    end
  end

  assign list_req_valid_o = req_valid_q;

  // ==========================================================================
  // Finished leaf
  // ==========================================================================

  // x and u per slot in the new order of the last broadcast
  logic [L-1:0][LEAF_MAX-1:0] x_new;
  logic [L-1:0][LEAF_MAX-1:0] u_new;

  always_comb begin
    for (int unsigned i = 0; i < L; i++) begin
      case (kind_q)
        LEAF_BIT: x_new[i] = LEAF_MAX'(sel_choice_i[i]);
        LEAF_REP: x_new[i] = {LEAF_MAX{sel_choice_i[i]}};
        default:  x_new[i] = cand_x_q[{sel_parent_i[i], sel_choice_i[i]}];
      endcase
      u_new[i] = cand_u_q[{sel_parent_i[i], sel_choice_i[i]}];
    end
  end

  always_comb begin
    leaf_o      = '0;
    leaf_o.last = final_q;
    case (kind_q)
      LEAF_RATE1: leaf_o.count = LEAF_INFO_W'(1 << log_q);
      LEAF_SPC:   leaf_o.count = LEAF_INFO_W'((1 << log_q) - 1);
      default:    leaf_o.count = LEAF_INFO_W'(1);
    endcase
    for (int unsigned i = 0; i < L; i++) begin
      case (kind_q)
        LEAF_RATE1: leaf_o.u[i] = u_new[i];
        LEAF_SPC:   leaf_o.u[i] = u_new[i] >> 1;
        default:    leaf_o.u[i] = LEAF_INFO_MAX'(sel_choice_i[i]);
      endcase
    end
  end

  assign leaf_valid_o = last_bcast;
  assign leaf_done_o  = last_bcast;

  // A RATE0 leaf writes its zeros with its last step, the others with their
  // last broadcast
  always_comb begin
    psum_we_o       = 1'b0;
    psum_leaf_log_o = log_q;
    psum_level_o    = level_q;
    psum_x_o        = '0;
    if (reduce_step && (step_kind_i == LEAF_RATE0) && step_last_i) begin
      psum_we_o       = !leaf_final_i;
      psum_leaf_log_o = child_log;
      psum_level_o    = leaf_level_i;
    end else if (last_bcast) begin
      psum_we_o = !final_q;
      psum_x_o  = x_new;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  // A RATE0 sum loads the request register the cycle after its last step,
  // which only a single bit would also want in that cycle
  assign leaf_ready_o = !pending_q && !order_busy && (!req_valid_q || list_req_ready_i) &&
      !(reduce_done && (step_kind_i == LEAF_BIT));
  assign leaf_idle_o = !reduce_busy && !pending_q && !req_valid_q && !inflight_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [2:0] loads;

  assign loads = 3'(load_bit) + 3'(load_sum) + 3'(load_first) + 3'(load_chain);

  // A flip leaf has no second chance at a round. The first is loaded in the
  // one cycle its rank is found, and every later one in the cycle after its
  // predecessor is accepted, which is the cycle before bng_list broadcasts
  // and takes it. A leaf that is free to load with its next rank found has
  // missed that cycle and would wait forever.
  logic late_round;
  logic flip_stalled;

  assign late_round = flip_free && !stop_i && (ranked > rank_now);
  assign flip_stalled = flip_leaf && !stop_i && !req_valid_q && !inflight_q && !load_first &&
      !((round_q == '0) && (ranked < rank_now));

  `BNG_ASSERT_STABLE(ReqStable, list_req_valid_o, list_req_ready_i, list_req_o)
  `BNG_ASSERT(OneLoadPerCycle, loads <= 3'd1)
  `BNG_ASSERT(ReqNotOverwritten, (load_bit || load_sum || load_first) |-> (!req_valid_q || accept))
  `BNG_ASSERT(NoLateRound, !late_round)
  `BNG_ASSERT(NoFlipStall, !flip_stalled)
  `BNG_ASSERT(ChainTakenWhenOffered, (list_req_valid_o && list_req_o.chain) |-> list_req_ready_i)
  `BNG_ASSERT(ChainOnlyInFlight, (list_req_valid_o && list_req_o.chain) |-> inflight_q)
  `BNG_ASSERT(SumTakenWhenOffered, (list_req_valid_o && sum_held_q) |-> list_req_ready_i)
  `BNG_ASSERT(FirstTakenWhenOffered, (list_req_valid_o && first_held_q) |-> list_req_ready_i)
  `BNG_ASSERT(HeldIsOneKind, !(sum_held_q && first_held_q))
  `BNG_ASSERT(HeldOnlyWhenValid, (sum_held_q || first_held_q) |-> req_valid_q)
  `BNG_ASSERT(LeafStartsWhenReady, (leaf_step && step_first_i) |-> leaf_ready_o)
  `BNG_ASSERT(SelectAnswersLeaf, sel_valid_i |-> pending_q && inflight_q)
  `BNG_ASSERT(NoStepWhileSelecting, pending_q |-> !step_valid_i || (kind_q == LEAF_REP))
  `BNG_ASSERT(FlipLeafOneChunk, flip_step |-> step_first_i && step_last_i)
  `BNG_ASSERT(RanksInTime, (leaf_bcast && flip_leaf) |-> (ranked > rank_now))
  `BNG_ASSERT(NoPsumWriteWithBroadcast, !(reduce_step && step_last_i && last_bcast))
  `BNG_ASSERT(SumOnlyForSumLeaves,
              (reduce_done && !stop_i) |-> (reduce_rep == (pending_q && kind_q == LEAF_REP)))
  `BNG_COVER(RepOverChunks, reduce_step && (step_kind_i == LEAF_REP) && !step_first_i)
  `BNG_COVER(Rate1Largest,
             flip_step && (step_kind_i == LEAF_RATE1) && (int'(child_log) == LEAF_LOG_MAX))
  `BNG_COVER(SpcLargest,
             flip_step && (step_kind_i == LEAF_SPC) && (int'(child_log) == LEAF_LOG_MAX))
  `BNG_COVER(ChainTaken, accept && req_q.chain)
  `BNG_COVER(LeafAbandoned, abandon)
  `BNG_ASSERT_KNOWN(ReqValidKnown, list_req_valid_o)
  `BNG_ASSERT_KNOWN(LeafValidKnown, leaf_valid_o)

endmodule

// ============================================================================
// bng_fv_list_sort.sv : survivors are the L smallest of 2L
// ============================================================================

`include "bng_fv.svh"

// Candidates are ordered by validity, then metric, then index, which is the
// tie rule. Survivor k must be a copy of the one candidate with exactly k
// candidates ahead of it in the set that entered two cycles before. Because
// the order is total, every count below 2L belongs to exactly one candidate.
//
// One solver call cannot hold the whole set, so the proof is split. The rank
// lemmas of candidate i (BNG_FV_LIST_SORT_LEMMA = i) tie the network's second
// stage to the count of candidates ahead of i and keep the ranks distinct.
// The survivor of rank k (BNG_FV_LIST_SORT_RANK = k) is then proved with every
// lemma assumed. A simulation asserts all of them.
module bng_fv_list_sort
  import bng_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input metric_t [2*L-1:0]          cand_metric_i,
    input logic    [2*L-1:0]          cand_valid_i,
    input logic                       out_valid_o,
    input metric_t [  L-1:0]          surv_metric_o,
    input logic    [  L-1:0][LOG_L:0] surv_src_o,
    input logic    [  L-1:0]          surv_valid_o,

    // Second stage, for the rank lemmas only
    input logic                       s1_valid_q,
    input logic    [2*L-1:0][LOG_L:0] rank
);

  localparam int unsigned NumCand = 2 * L;
  localparam int unsigned IndexW = LOG_L + 1;
  localparam int unsigned OrderW = 1 + METRIC_W + IndexW;

  typedef logic [OrderW-1:0] order_t;
  typedef logic [IndexW-1:0] count_t;

  `BNG_FV_START_IN_RESET

  // ==========================================================================
  // Reference pipeline
  // ==========================================================================

  metric_t [1:0][NumCand-1:0] metric_q;
  logic    [1:0][NumCand-1:0] cand_valid_q;

`ifdef BNG_FORMAL
  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid_i};
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    metric_q     <= {metric_q[0], cand_metric_i};
    cand_valid_q <= {cand_valid_q[0], cand_valid_i};
  end

  // ==========================================================================
  // Order of the set that leaves now
  // ==========================================================================

  // Sort key of candidate i of the set in stage 1 or 2: invalid after valid,
  // then metric, then index
  function automatic order_t order_in(int unsigned stage, int unsigned index);
    logic valid;
    valid = cand_valid_q[stage][index];
    return {!valid, valid ? metric_q[stage][index] : metric_t'(0), IndexW'(index)};
  endfunction

  function automatic order_t order_of(int unsigned index);
    return order_in(1, index);
  endfunction

  order_t [      L-1:0]              surv_order;
  logic   [      L-1:0]              surv_copied;
  logic   [      L-2:0]              surv_ascending;
  logic   [      L-1:0]              surv_distinct;
  logic   [NumCand-1:0]              chosen;
  logic   [NumCand-1:0]              left_behind;
  count_t [NumCand-1:0]              ahead_q;
  logic   [      L-1:0][NumCand-1:0] rank_held;
  count_t [NumCand-1:0]              ahead_in_stage;
  logic   [NumCand-1:0]              rank_counted;
  logic   [NumCand-1:0][NumCand-1:0] rank_apart;

  always_comb begin
    chosen = '0;
    for (int unsigned k = 0; k < L; k++) begin
      surv_order[k] = order_of(32'(surv_src_o[k]));
      surv_copied[k] = surv_valid_o[k] == cand_valid_q[1][surv_src_o[k]] &&
                       (!surv_valid_o[k] || surv_metric_o[k] == metric_q[1][surv_src_o[k]]);
      chosen[surv_src_o[k]] = 1'b1;
    end

    for (int unsigned k = 0; k + 1 < L; k++) begin
      surv_ascending[k] = surv_order[k] < surv_order[k+1];
    end

    for (int unsigned k = 0; k < L; k++) begin
      surv_distinct[k] = 1'b1;
      for (int unsigned other = 0; other < L; other++) begin
        if (other != k && surv_src_o[other] == surv_src_o[k]) begin
          surv_distinct[k] = 1'b0;
        end
      end
    end

    for (int unsigned i = 0; i < NumCand; i++) begin
      left_behind[i] = chosen[i] || order_of(i) > surv_order[L-1];
    end
  end

  // Candidates ahead of each candidate, counted while the set is in the second
  // stage and kept for the cycle it leaves, and the survivor each count selects
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      ahead_in_stage[i] = '0;
      for (int unsigned j = 0; j < NumCand; j++) begin
        if (j != i) begin
          ahead_in_stage[i] = ahead_in_stage[i] + count_t'(order_in(0, j) < order_in(0, i));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_q <= ahead_in_stage;
  end

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned i = 0; i < NumCand; i++) begin
        rank_held[k][i] = ahead_q[i] != count_t'(k) ||
                          (surv_src_o[k] == IndexW'(i) && surv_valid_o[k] == cand_valid_q[1][i] &&
                           (!surv_valid_o[k] || surv_metric_o[k] == metric_q[1][i]));
      end
    end
  end

  // Each pair of candidates belongs to the lemma of one of them, chosen so
  // that every lemma holds L - 1 or L pairs
  function automatic logic pair_of(int unsigned i, int unsigned j);
    int unsigned distance;
    distance = (j + NumCand - i) % NumCand;
    return (distance >= 1 && distance < L) || (distance == L && i < L);
  endfunction

  // Rank lemmas on the set in the second stage
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      rank_counted[i] = rank[i] == ahead_in_stage[i];
      for (int unsigned j = 0; j < NumCand; j++) begin
        rank_apart[i][j] = !pair_of(i, j) || rank[i] != rank[j];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  LatencyTwo :
  assert property (@(posedge clk_i) !rst_ni || out_valid_o == valid_q[1]);

`ifdef BNG_FV_LIST_SORT_RANK
  localparam int CheckedRank = `BNG_FV_LIST_SORT_RANK;
`else
  localparam int CheckedRank = -1;
`endif
`ifdef BNG_FV_LIST_SORT_LEMMA
  localparam int CheckedLemma = `BNG_FV_LIST_SORT_LEMMA;
`else
  localparam int CheckedLemma = -1;
`endif

  // Lemmas are asserted in their own task and assumed in the survivor tasks
  for (genvar i = 0; i < NumCand; i++) begin : gen_lemma
    if (CheckedLemma == i) begin : gen_assert
      RankCounted :
      assert property (@(posedge clk_i) !rst_ni || !s1_valid_q || rank_counted[i]);
      RanksDistinct :
      assert property (@(posedge clk_i) !rst_ni || !s1_valid_q || &rank_apart[i]);
    end else if (CheckedRank >= 0) begin : gen_assume
      RankCounted :
      assume property (@(posedge clk_i) !rst_ni || !s1_valid_q || rank_counted[i]);
      RanksDistinct :
      assume property (@(posedge clk_i) !rst_ni || !s1_valid_q || &rank_apart[i]);
    end
  end

  for (genvar k = 0; k < L; k++) begin : gen_rank
    if (CheckedRank == k) begin : gen_checked
      SurvivorRanked :
      assert property (@(posedge clk_i) !rst_ni || !out_valid_o || &rank_held[k]);
    end
  end

  // The whole-set forms below follow from SurvivorRanked, and are too large for
  // one solver call, so they are checked in simulation only
  logic unused_whole_set;
  assign unused_whole_set = ^{surv_copied, surv_ascending, surv_distinct, left_behind};
`else
  LatencyTwo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##2 out_valid_o)
  else $error("%m: LatencyTwo failed");
  NothingExtra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i |-> ##2 !out_valid_o)
  else $error("%m: NothingExtra failed");
  SurvivorsCopied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> &surv_copied)
  else $error("%m: SurvivorsCopied failed");
  SurvivorsDistinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> &surv_distinct)
  else $error("%m: SurvivorsDistinct failed");
  SurvivorsAscending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> &surv_ascending)
  else $error("%m: SurvivorsAscending failed");
  OthersFollow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> &left_behind)
  else $error("%m: OthersFollow failed");

  for (genvar i = 0; i < NumCand; i++) begin : gen_lemma
    RankCounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> rank_counted[i])
    else $error("%m: RankCounted failed for candidate %0d", i);
    RanksDistinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> &rank_apart[i])
    else $error("%m: RanksDistinct failed for candidate %0d", i);
  end

  for (genvar k = 0; k < L; k++) begin : gen_rank
    SurvivorRanked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> &rank_held[k])
    else $error("%m: SurvivorRanked failed for survivor %0d", k);
  end
`endif

endmodule

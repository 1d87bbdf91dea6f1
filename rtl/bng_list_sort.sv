// ============================================================================
// bng_list_sort.sv : two-stage selection of L survivors from 2L
// ============================================================================

`include "bng_assert.svh"

module bng_list_sort
  import bng_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  metric_t [2*L-1:0]          cand_metric_i,
    input  logic    [2*L-1:0]          cand_valid_i,
    output logic                       out_valid_o,
    output metric_t [  L-1:0]          surv_metric_o,
    output logic    [  L-1:0][LOG_L:0] surv_src_o,
    output logic    [  L-1:0]          surv_valid_o
);

  localparam int unsigned NumCand = 2 * L;
  localparam int unsigned RankW = LOG_L + 1;
  localparam int unsigned KeyW = METRIC_W + 1;
  localparam int unsigned NumPairs = NumCand * (NumCand - 1) / 2;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [RankW-1:0] rank_t;

  // Bit of the pair (a, b), a < b, in row order
  function automatic int unsigned pair(int unsigned a, int unsigned b);
    return a * (2 * NumCand - a - 1) / 2 + (b - a - 1);
  endfunction

  // ==========================================================================
  // Stage 1: pairwise order
  // ==========================================================================

  // An invalid candidate gets the key {1, 0}, so it follows every valid one
  // and invalid candidates keep index order among themselves. Only the
  // order of a before b for a < b is kept, and the other half is its
  // complement.
  key_t [ NumCand-1:0] key;
  logic [NumPairs-1:0] precedes;

  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      key[i] = cand_valid_i[i] ? {1'b0, cand_metric_i[i]} : {1'b1, {METRIC_W{1'b0}}};
    end
  end

  always_comb begin
    for (int a = 0; a < NumCand; a++) begin
      for (int b = a + 1; b < NumCand; b++) begin
        precedes[pair(a, b)] = (key[a] <= key[b]);
      end
    end
  end

  logic                   s1_valid_q;
  logic    [NumPairs-1:0] s1_precedes_q;
  metric_t [ NumCand-1:0] s1_metric_q;
  logic    [ NumCand-1:0] s1_cand_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_precedes_q   <= precedes;
    s1_metric_q     <= cand_metric_i;
    s1_cand_valid_q <= cand_valid_i;
  end

  // ==========================================================================
  // Stage 2: rank and pick
  // ==========================================================================

  // Rank i counts the candidates that precede candidate i
  rank_t [NumCand-1:0] rank;

  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NumCand; j++) begin
        if (j < i) begin
          rank[i] = rank[i] + rank_t'(s1_precedes_q[pair(j, i)]);
        end else if (j > i) begin
          rank[i] = rank[i] + rank_t'(!s1_precedes_q[pair(i, j)]);
        end
      end
    end
  end

  logic    [L-1:0][NumCand-1:0] pick;
  metric_t [L-1:0]              pick_metric;
  logic    [L-1:0][    LOG_L:0] pick_src;
  logic    [L-1:0]              pick_valid;

  always_comb begin
    for (int k = 0; k < L; k++) begin
      pick_metric[k] = '0;
      pick_src[k]    = '0;
      pick_valid[k]  = 1'b0;
      for (int i = 0; i < NumCand; i++) begin
        pick[k][i] = (rank[i] == rank_t'(k));
        pick_metric[k] |= pick[k][i] ? s1_metric_q[i] : '0;
        pick_src[k] |= pick[k][i] ? (LOG_L + 1)'(i) : '0;
        pick_valid[k] |= pick[k][i] & s1_cand_valid_q[i];
      end
    end
  end

  logic                     s2_valid_q;
  metric_t [L-1:0]          s2_metric_q;
  logic    [L-1:0][LOG_L:0] s2_src_q;
  logic    [L-1:0]          s2_cand_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_metric_q     <= pick_metric;
    s2_src_q        <= pick_src;
    s2_cand_valid_q <= pick_valid;
  end

  assign out_valid_o   = s2_valid_q;
  assign surv_metric_o = s2_metric_q;
  assign surv_src_o    = s2_src_q;
  assign surv_valid_o  = s2_cand_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef BNG_ASSERT_ON
  logic [NumCand-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int i = 0; i < NumCand; i++) begin
      rank_seen[rank[i]] = 1'b1;
    end
  end

  logic [L-2:0] out_ordered;

  always_comb begin
    for (int k = 0; k + 1 < L; k++) begin
      out_ordered[k] = !surv_valid_o[k + 1] ||
          (surv_valid_o[k] && ({surv_metric_o[k], surv_src_o[k]} <
                               {surv_metric_o[k + 1], surv_src_o[k + 1]}));
    end
  end
`endif

  `BNG_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `BNG_ASSERT(CandKnown, in_valid_i |-> !$isunknown({cand_metric_i, cand_valid_i}))
  `BNG_ASSERT(RanksArePermutation, s1_valid_q |-> (&rank_seen))
  `BNG_ASSERT(SurvivorsOrdered, out_valid_o |-> (&out_ordered))

endmodule

// ============================================================================
// bng_fv_list_sort.sv : survivors are the L smallest of 2L
// ============================================================================

`include "bng_fv.svh"

// Candidates are ordered by validity, then metric, then index, which is the
// tie rule. The survivors must be in that order, distinct, copied from their
// sources, and ahead of every candidate left out.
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
    input logic    [  L-1:0]          surv_valid_o
);

  localparam int unsigned NumCand = 2 * L;
  localparam int unsigned IndexW = LOG_L + 1;
  localparam int unsigned OrderW = 1 + METRIC_W + IndexW;

  typedef logic [OrderW-1:0] order_t;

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

  // Sort key of candidate i: invalid after valid, then metric, then index
  function automatic order_t order_of(int unsigned index);
    logic valid;
    valid = cand_valid_q[1][index];
    return {!valid, valid ? metric_q[1][index] : metric_t'(0), IndexW'(index)};
  endfunction

  order_t [      L-1:0] surv_order;
  logic   [      L-1:0] surv_copied;
  logic   [      L-2:0] surv_ascending;
  logic   [      L-1:0] surv_distinct;
  logic   [NumCand-1:0] chosen;
  logic   [NumCand-1:0] left_behind;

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

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  LatencyTwo :
  assert property (@(posedge clk_i) !rst_ni || out_valid_o == valid_q[1]);
  SurvivorsCopied :
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o || &surv_copied);
  SurvivorsDistinct :
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o || &surv_distinct);
  SurvivorsAscending :
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o || &surv_ascending);
  OthersFollow :
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o || &left_behind);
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
`endif

endmodule

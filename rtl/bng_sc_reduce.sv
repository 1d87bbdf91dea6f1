// ============================================================================
// bng_sc_reduce.sv : RATE0 and REP penalty sums
// ============================================================================

`include "bng_assert.svh"

module bng_sc_reduce
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned SumW    = LLR_W - 1 + ElemLog
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  step_i,
    input  logic                                  rep_i,
    input  logic                                  first_i,
    input  logic                                  last_i,
    input  logic    [LOG_N_W-1:0]                 size_log_i,
    input  llr_t    [      L-1:0][LANE_ELEMS-1:0] llr_i,
    input  logic    [      L-1:0]                 active_i,
    output logic                                  busy_o,
    output logic                                  done_o,
    output logic                                  rep_o,
    output metric_t [      L-1:0]                 zeros_o,
    output metric_t [      L-1:0]                 ones_o
);

  // Sum of |llr| over the entries whose sign matches, as a balanced tree
  function automatic logic [SumW-1:0] signed_sum(llr_t [LANE_ELEMS-1:0] llr, logic negative);
    logic [SumW-1:0] part[LANE_ELEMS];
    for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
      if (negative) begin
        part[e] = llr[e][LLR_W-1] ? SumW'(-llr[e]) : '0;
      end else begin
        part[e] = llr[e][LLR_W-1] ? '0 : SumW'(llr[e]);
      end
    end
    for (int unsigned width = LANE_ELEMS / 2; width >= 1; width = width / 2) begin
      for (int unsigned e = 0; e < width; e++) begin
        part[e] = part[2*e] + part[2*e+1];
      end
    end
    return part[0];
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================

  llr_t [L-1:0][LANE_ELEMS-1:0] capture_q;
  llr_t [L-1:0][LANE_ELEMS-1:0] capture_d;
  logic capture_valid_q;
  logic capture_first_q;
  logic capture_last_q;
  logic capture_rep_q;

  // Entries past a small leaf and inactive lanes add nothing
  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
        capture_d[k][e] = (active_i[k] && ((e >> size_log_i) == 0)) ? llr_i[k][e] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      capture_q <= capture_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_first_q <= 1'b0;
      capture_last_q  <= 1'b0;
      capture_rep_q   <= 1'b0;
    end else begin
      capture_valid_q <= step_i;
      if (step_i) begin
        capture_first_q <= first_i;
        capture_last_q  <= last_i;
        capture_rep_q   <= rep_i;
      end
    end
  end

  // ==========================================================================
  // Sums over the chunks
  // ==========================================================================

  metric_t [L-1:0] zeros_d;
  metric_t [L-1:0] ones_d;
  metric_t [L-1:0] zeros_q;
  metric_t [L-1:0] ones_q;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      zeros_d[k] = (capture_first_q ? '0 : zeros_q[k]) + METRIC_W'(signed_sum(capture_q[k], 1'b1));
      ones_d[k]  = (capture_first_q ? '0 : ones_q[k]) + METRIC_W'(signed_sum(capture_q[k], 1'b0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      zeros_q <= zeros_d;
      ones_q  <= ones_d;
    end
  end

  // The sums leave from their registers in the cycle after done_o and hold
  // until the next chunk is summed, so the adder tree ends at a flop here
  assign busy_o  = capture_valid_q;
  assign done_o  = capture_valid_q && capture_last_q;
  assign rep_o   = capture_rep_q;
  assign zeros_o = zeros_q;
  assign ones_o  = ones_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(ChunksInOrder, (step_i && !first_i) |-> $past(step_i) && !$past(last_i))
  `BNG_ASSERT(KindHeldOverChunks, (step_i && !first_i) |-> (rep_i == capture_rep_q))
  `BNG_ASSERT_KNOWN(DoneKnown, done_o)

endmodule

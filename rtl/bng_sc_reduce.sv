// ============================================================================
// bng_sc_reduce.sv : RATE0 and REP penalty sums
// ============================================================================

`include "bng_assert.svh"

module bng_sc_reduce
  import bng_pkg::*;
(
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

  // ==========================================================================
  // Chunk flags
  // ==========================================================================

  logic capture_valid_q;
  logic capture_last_q;
  logic capture_rep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_last_q  <= 1'b0;
      capture_rep_q   <= 1'b0;
    end else begin
      capture_valid_q <= step_i;
      if (step_i) begin
        capture_last_q  <= last_i;
        capture_rep_q   <= rep_i;
      end
    end
  end

  // ==========================================================================
  // Sums per path
  // ==========================================================================

  // The sums leave from their registers in the cycle after done_o and hold
  // until the next chunk is summed, so the adder tree ends at a flop
  for (genvar k = 0; k < L; k++) begin : gen_path
    bng_sc_reduce_path u_path (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .step_i    (step_i),
        .first_i   (first_i),
        .active_i  (active_i[k]),
        .size_log_i(size_log_i),
        .llr_i     (llr_i[k]),
        .zeros_o   (zeros_o[k]),
        .ones_o    (ones_o[k])
    );
  end

  assign busy_o = capture_valid_q;
  assign done_o = capture_valid_q && capture_last_q;
  assign rep_o  = capture_rep_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(ChunksInOrder, (step_i && !first_i) |-> $past(step_i) && !$past(last_i))
  `BNG_ASSERT(KindHeldOverChunks, (step_i && !first_i) |-> (rep_i == capture_rep_q))
  `BNG_ASSERT_KNOWN(DoneKnown, done_o)

endmodule

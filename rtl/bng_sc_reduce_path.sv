// ============================================================================
// bng_sc_reduce_path.sv : RATE0 and REP penalty sums of one path
// ============================================================================

`include "bng_assert.svh"

module bng_sc_reduce_path
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned SumW    = LLR_W - 1 + ElemLog
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     step_i,
    input  logic                     first_i,
    input  logic                     active_i,
    input  logic    [   LOG_N_W-1:0] size_log_i,
    input  llr_t    [LANE_ELEMS-1:0] llr_i,
    output metric_t                  zeros_o,
    output metric_t                  ones_o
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

  llr_t [LANE_ELEMS-1:0] capture_q;
  llr_t [LANE_ELEMS-1:0] capture_d;
  logic                  capture_valid_q;
  logic                  capture_first_q;

  // Entries past a small leaf and an inactive path add nothing
  always_comb begin
    for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
      capture_d[e] = (active_i && ((e >> size_log_i) == 0)) ? llr_i[e] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      capture_q <= capture_d;
    end
  end

  // Each path registers the chunk flags itself, because the first flag
  // selects the accumulator input ahead of the adder tree, and a flag
  // arriving from outside would leave the tree too little of the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_first_q <= 1'b0;
    end else begin
      capture_valid_q <= step_i;
      if (step_i) begin
        capture_first_q <= first_i;
      end
    end
  end

  // ==========================================================================
  // Sums over the chunks
  // ==========================================================================

  metric_t zeros_d;
  metric_t ones_d;
  metric_t zeros_q;
  metric_t ones_q;

  assign zeros_d = (capture_first_q ? '0 : zeros_q) + METRIC_W'(signed_sum(capture_q, 1'b1));
  assign ones_d  = (capture_first_q ? '0 : ones_q) + METRIC_W'(signed_sum(capture_q, 1'b0));

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      zeros_q <= zeros_d;
      ones_q  <= ones_d;
    end
  end

  assign zeros_o = zeros_q;
  assign ones_o  = ones_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(StepKnown, step_i)

endmodule

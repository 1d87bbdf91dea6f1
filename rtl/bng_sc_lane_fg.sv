// ============================================================================
// bng_sc_lane_fg.sv : operand crossbar and f/g elements of one lane
// ============================================================================

`include "bng_assert.svh"

module bng_sc_lane_fg
  import bng_pkg::*;
(
    // Clock and reset serve the assertions only
    input logic clk_i,
    input logic rst_ni,

    input  logic                                  step_valid_i,
    input  logic                                  step_right_i,
    input  logic                                  step_root_i,
    input  logic [    SLOT_W-1:0]                 read_copy_i,
    input  llr_t [         L-1:0][LANE_ELEMS-1:0] copy_a_i,
    input  llr_t [         L-1:0][LANE_ELEMS-1:0] copy_b_i,
    input  llr_t [LANE_ELEMS-1:0]                 chan_a_i,
    input  llr_t [LANE_ELEMS-1:0]                 chan_b_i,
    input  logic [LANE_ELEMS-1:0]                 beta_i,
    output llr_t [LANE_ELEMS-1:0]                 child_llr_o
);

  localparam int unsigned SumW = LLR_W + 1;
  localparam int unsigned LaneW = LANE_ELEMS * LLR_W;

  typedef logic signed [SumW-1:0] llr_sum_t;

  // The result is a, -a, b or -b. The operand of smaller magnitude is found
  // from the signed values (a < b for equal signs, the sign of a + b for
  // opposite ones), so no magnitude is formed ahead of the compare. A tie may
  // take either operand, because both give the same result.
  function automatic llr_t f_min(llr_t a, llr_t b, llr_sum_t sum);
    logic take_a;
    take_a = a[LLR_W-1] ^ ((a[LLR_W-1] == b[LLR_W-1]) ? (a < b) : (sum < 0));
    return take_a ? (b[LLR_W-1] ? -a : a) : (a[LLR_W-1] ? -b : b);
  endfunction

  function automatic llr_t saturate(llr_sum_t sum);
    if (int'(sum) > LLR_MAX) begin
      return llr_t'(LLR_MAX);
    end else if (int'(sum) < -LLR_MAX) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(sum);
  endfunction

  // ==========================================================================
  // Operands
  // ==========================================================================

  // Each copy has a decoded select of its own, which meets one gate per
  // operand bit instead of every level of a multiplexer tree
  logic [L-1:0] copy_pick;
  llr_t [LANE_ELEMS-1:0] copy_a;
  llr_t [LANE_ELEMS-1:0] copy_b;
  llr_t [LANE_ELEMS-1:0] op_a;
  llr_t [LANE_ELEMS-1:0] op_b;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      copy_pick[k] = (read_copy_i == SLOT_W'(k));
    end
  end

  always_comb begin
    copy_a = '0;
    copy_b = '0;
    for (int unsigned k = 0; k < L; k++) begin
      copy_a |= copy_a_i[k] & {LaneW{copy_pick[k]}};
      copy_b |= copy_b_i[k] & {LaneW{copy_pick[k]}};
    end
  end

  // The root is shared by every path, so it bypasses the crossbar
  assign op_a = step_root_i ? chan_a_i : copy_a;
  assign op_b = step_root_i ? chan_b_i : copy_b;

  // ==========================================================================
  // Elements
  // ==========================================================================

  // f and both g results are formed side by side and picked at the end
  for (genvar e = 0; e < LANE_ELEMS; e++) begin : gen_elem
    llr_sum_t sum;
    llr_sum_t diff;
    llr_t     f_result;
    llr_t     g_result;

    assign sum            = llr_sum_t'(op_b[e]) + llr_sum_t'(op_a[e]);
    assign diff           = llr_sum_t'(op_b[e]) - llr_sum_t'(op_a[e]);
    assign f_result       = f_min(op_a[e], op_b[e], sum);
    assign g_result       = beta_i[e] ? saturate(diff) : saturate(sum);

    assign child_llr_o[e] = step_right_i ? g_result : f_result;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(RootKnown, step_valid_i ? step_root_i : 1'b0)
  `BNG_ASSERT_KNOWN(CopyKnown, (step_valid_i && !step_root_i) ? read_copy_i : '0)

endmodule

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

  function automatic llr_t f_min(llr_t a, llr_t b);
    logic [LLR_W-1:0] mag_a;
    logic [LLR_W-1:0] mag_b;
    logic [LLR_W-1:0] mag;
    mag_a = a[LLR_W-1] ? -a : a;
    mag_b = b[LLR_W-1] ? -b : b;
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[LLR_W-1] ^ b[LLR_W-1]) ? -mag : mag;
  endfunction

  function automatic llr_t g_sum(llr_t a, llr_t b, logic beta);
    logic signed [LLR_W:0] sum;
    sum = beta ? ((LLR_W + 1)'(b) - (LLR_W + 1)'(a)) : ((LLR_W + 1)'(b) + (LLR_W + 1)'(a));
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

  // The root is shared by every path, so it bypasses the crossbar
  llr_t [LANE_ELEMS-1:0] op_a;
  llr_t [LANE_ELEMS-1:0] op_b;

  assign op_a = step_root_i ? chan_a_i : copy_a_i[read_copy_i];
  assign op_b = step_root_i ? chan_b_i : copy_b_i[read_copy_i];

  // ==========================================================================
  // Elements
  // ==========================================================================

  for (genvar e = 0; e < LANE_ELEMS; e++) begin : gen_elem
    assign child_llr_o[e] = step_right_i ? g_sum(
        op_a[e], op_b[e], beta_i[e]
    ) : f_min(
        op_a[e], op_b[e]
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(RootKnown, step_valid_i ? step_root_i : 1'b0)
  `BNG_ASSERT_KNOWN(CopyKnown, (step_valid_i && !step_root_i) ? read_copy_i : '0)

endmodule

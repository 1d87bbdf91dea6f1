// ============================================================================
// bng_walk_check.sv : walk stops once every path is flagged
// ============================================================================

`include "bng_assert.svh"

// Bingen-SCL Decoder Core (section 3): the walk issues no new node after
// bng_crc reports every path flagged, and a node whose chunks have begun
// issues the rest. A first chunk is the start of a node.
module bng_walk_check (
    input logic clk_i,
    input logic rst_ni,
    input logic dec_start_i,
    input logic flag_valid_i,
    input logic all_flagged_i,
    input logic step_valid_i,
    input logic step_first_i
);

  logic kill;
  logic stopped_q;

  assign kill = flag_valid_i && all_flagged_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (dec_start_i) begin
      stopped_q <= 1'b0;
    end else if (kill) begin
      stopped_q <= 1'b1;
    end
  end

  `BNG_ASSERT(NoNodeAfterAllFlagged, (step_valid_i && step_first_i) |-> !(kill || stopped_q))

endmodule

bind bng_sc_ctrl bng_walk_check u_walk_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dec_start_i  (dec_start_o),
    .flag_valid_i (flag_valid_i),
    .all_flagged_i(all_flagged_i),
    .step_valid_i (step_valid_o),
    .step_first_i (step_first_o)
);

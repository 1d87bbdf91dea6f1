// ============================================================================
// bng_reset_if.sv : reset request from the test to the block
// ============================================================================

interface bng_reset_if (
    input logic clk_i
);

  logic request;
  logic release_q;
  logic rst_n;
  logic kick;

  // Reset is pulsed high between 1 ps and 2 ps, before the first clock edge.
  // A release flop that starts low at random would otherwise hold rst_n low
  // from time zero with no falling edge, and the flops of the block would
  // keep their random state until the first clock edge.
  initial begin
    kick = 1'b0;
    request = 1'b1;
    #1 kick = 1'b1;
    #1 kick = 1'b0;
  end

  always_ff @(posedge clk_i or posedge request) begin
    if (request) release_q <= 1'b0;
    else release_q <= 1'b1;
  end

  assign rst_n = kick || (release_q && !request);

endinterface

// ============================================================================
// bng_reset_if.sv : reset request from the test to the block
// ============================================================================

interface bng_reset_if (
    input logic clk_i
);

  logic request;
  logic release_q;
  logic rst_n;

  // The first request comes after time 0, so rst_n falls with a real edge
  // whatever the random initial state.
  initial begin
    request = 1'b0;
    #1 request = 1'b1;
  end

  always_ff @(posedge clk_i or posedge request) begin
    if (request) release_q <= 1'b0;
    else release_q <= 1'b1;
  end

  assign rst_n = release_q && !request;

endinterface

// ============================================================================
// bng_stream_if.sv : AXI4-Stream soft-bit port
// ============================================================================

interface bng_stream_if (
    input logic clk_i,
    input logic rst_ni
);

  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 1:0] tuser;

  longint unsigned cycle;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // ==========================================================================
  // Source rules
  // ==========================================================================

  StreamHold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tvalid && !tready) |=> tvalid && $stable({tdata, tkeep, tlast, tuser}))
    else $error("stream source dropped a beat before TREADY");

endinterface

// ============================================================================
// bng_axi_if.sv : AXI4 write master port of the result ring
// ============================================================================

interface bng_axi_if (
    input logic clk_i,
    input logic rst_ni
);

  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;

  longint unsigned cycle;
  int unsigned     beat;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // W beats of the current burst, restarted by a reset of the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat <= 0;
    else if (wvalid && wready) beat <= wlast ? 0 : beat + 1;
  end

  // ==========================================================================
  // Master rules
  // ==========================================================================

  AwHold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (awvalid && !awready) |=> awvalid &&
          $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
    else $error("AW payload changed before AWREADY");

  WHold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wvalid && !wready) |=> wvalid && $stable({wdata, wstrb, wlast}))
    else $error("W payload changed before WREADY");

  AwFormat : assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid |-> awid == 4'd0 && awlen == 8'd3 && awsize == 3'd4 && awburst == 2'd1 &&
          awcache == 4'd0 && awprot == 3'd0 && awaddr[5:0] == 6'd0)
    else $error("AW burst is not one aligned 4-beat INCR of 16 bytes: len %0d size %0d burst %0d addr %h",
                awlen, awsize, awburst, awaddr);

  WStrobes : assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> wstrb == '1)
    else $error("WSTRB not all ones");

  WLastFourth : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid |-> wlast == (beat == 3))
    else $error("WLAST %0d on beat %0d of the burst", wlast, beat);

  AxiKnown : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({awvalid, wvalid, bready}))
    else $error("AXI handshake output unknown");

endinterface

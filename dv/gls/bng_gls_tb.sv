// ============================================================================
// bng_gls_tb.sv : synthesized bng_top leaving reset from X
// ============================================================================

module bng_gls_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int HalfPeriodPs  = 1302;
  localparam int PowerUpCycles = 4;
  localparam int ResetCycles   = 8;
  localparam int RunCycles     = 100;
  localparam int ReportLimit   = 20;

  // ==========================================================================
  // Block
  // ==========================================================================

  reg clk;
  reg rst_ni;

  wire          s_axis_tready_o;
  wire [  31:0] prdata_o;
  wire          pready_o;
  wire          pslverr_o;
  wire          m_axi_awvalid_o;
  wire [   3:0] m_axi_awid_o;
  wire [  31:0] m_axi_awaddr_o;
  wire [   7:0] m_axi_awlen_o;
  wire [   2:0] m_axi_awsize_o;
  wire [   1:0] m_axi_awburst_o;
  wire [   3:0] m_axi_awcache_o;
  wire [   2:0] m_axi_awprot_o;
  wire          m_axi_wvalid_o;
  wire [ 127:0] m_axi_wdata_o;
  wire [  15:0] m_axi_wstrb_o;
  wire          m_axi_wlast_o;
  wire          m_axi_bready_o;
  wire          irq_o;

  // Inputs idle, AXI slave ready
  bng_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (64'd0),
      .s_axis_tkeep_i (8'd0),
      .s_axis_tlast_i (1'b0),
      .s_axis_tuser_i (2'd0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        (12'd0),
      .pwdata_i       (32'd0),
      .pstrb_i        (4'd0),
      .pprot_i        (3'd0),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (4'd0),
      .m_axi_bresp_i  (2'd0),
      .irq_o          (irq_o)
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================

  // Each output must be 0 or 1 in every bit, and hold its reset value from
  // the interface document while rst_ni is low
  integer checked_edges;
  integer reset_edges;
  integer unknown_count;
  integer wrong_count;
  reg     checking;

`define BNG_GLS_PORT(port, reset_value)                                         \
  if (^(port) === 1'bx) begin                                                   \
    unknown_count = unknown_count + 1;                                          \
    if (unknown_count + wrong_count <= ReportLimit)                             \
      $display("%0t ERROR %s is unknown (%h)", $time, `"port`", port);          \
  end else if (!rst_ni && (port) !== (reset_value)) begin                       \
    wrong_count = wrong_count + 1;                                              \
    if (unknown_count + wrong_count <= ReportLimit)                             \
      $display("%0t ERROR %s is %h in reset, not %h", $time, `"port`", port,    \
               reset_value);                                                    \
  end

  always @(negedge clk) begin
    if (checking) begin
      checked_edges = checked_edges + 1;
      if (!rst_ni) reset_edges = reset_edges + 1;

      // Control outputs
      `BNG_GLS_PORT(s_axis_tready_o, 1'b0)
      `BNG_GLS_PORT(pready_o, 1'b0)
      `BNG_GLS_PORT(pslverr_o, 1'b0)
      `BNG_GLS_PORT(m_axi_awvalid_o, 1'b0)
      `BNG_GLS_PORT(m_axi_wvalid_o, 1'b0)
      `BNG_GLS_PORT(m_axi_wlast_o, 1'b0)
      `BNG_GLS_PORT(m_axi_bready_o, 1'b0)
      `BNG_GLS_PORT(irq_o, 1'b0)

      // Data outputs
      `BNG_GLS_PORT(prdata_o, 32'd0)
      `BNG_GLS_PORT(m_axi_awid_o, 4'd0)
      `BNG_GLS_PORT(m_axi_awaddr_o, 32'd0)
      `BNG_GLS_PORT(m_axi_awlen_o, 8'd3)
      `BNG_GLS_PORT(m_axi_awsize_o, 3'd4)
      `BNG_GLS_PORT(m_axi_awburst_o, 2'd1)
      `BNG_GLS_PORT(m_axi_awcache_o, 4'd0)
      `BNG_GLS_PORT(m_axi_awprot_o, 3'd0)
      `BNG_GLS_PORT(m_axi_wdata_o, 128'd0)
      `BNG_GLS_PORT(m_axi_wstrb_o, 16'hffff)
    end
  end

`undef BNG_GLS_PORT

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  // Flops and RAMs start at X and are clocked before reset is applied.
  // rst_ni changes a quarter period after a rising edge.
  initial begin
    rst_ni        = 1'b1;
    checking      = 1'b0;
    checked_edges = 0;
    reset_edges   = 0;
    unknown_count = 0;
    wrong_count   = 0;

    repeat (PowerUpCycles) @(posedge clk);
    #(HalfPeriodPs / 2);
    rst_ni   = 1'b0;
    checking = 1'b1;

    repeat (ResetCycles) @(posedge clk);
    #(HalfPeriodPs / 2);
    rst_ni = 1'b1;

    repeat (RunCycles) @(posedge clk);
    @(negedge clk);
    #1;

    $display("bng_gls_tb: %0d clock cycles from X with rst_ni high, %0d with rst_ni low, %0d after release",
             PowerUpCycles, ResetCycles, RunCycles);
    $display("bng_gls_tb: control outputs s_axis_tready_o pready_o pslverr_o m_axi_awvalid_o m_axi_wvalid_o");
    $display("bng_gls_tb:   m_axi_wlast_o m_axi_bready_o irq_o, data outputs prdata_o and m_axi_aw*, m_axi_wdata_o,");
    $display("bng_gls_tb:   m_axi_wstrb_o, 18 outputs of 240 bits");
    $display("bng_gls_tb: every bit known at %0d falling edges from the first after rst_ni fell,",
             checked_edges);
    $display("bng_gls_tb:   and the reset value of every output at the %0d of them with rst_ni low",
             reset_edges);
    if (unknown_count == 0 && wrong_count == 0 && reset_edges == ResetCycles &&
        checked_edges == ResetCycles + RunCycles + 1) begin
      $display("bng_gls_tb: PASS");
    end else begin
      $fatal(1, "bng_gls_tb: FAIL, %0d unknown and %0d wrong reset values, %0d edges checked",
             unknown_count, wrong_count, checked_edges);
    end
    $finish;
  end

endmodule

// ============================================================================
// bng_top_tb.sv : top-level testbench of bng_top
// ============================================================================

module bng_top_tb #(
    parameter bit ScanBuild = 1'b0
);

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;
  import bng_top_tb_pkg::*;

  localparam int HalfPeriodPs = 1302;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  bng_reset_if  rif (.clk_i(clk));
  bng_stream_if sif (.clk_i(clk), .rst_ni(rst_n));
  bng_apb_if    pif (.clk_i(clk), .rst_ni(rst_n));
  bng_axi_if    aif (.clk_i(clk), .rst_ni(rst_n));

  assign rst_n = rif.rst_n;

  // ==========================================================================
  // Block
  // ==========================================================================

`ifdef BNG_GLS
  // The synthesized netlist is the ue build and has no parameters
  bng_top dut (
`else
  bng_top #(
      .Build(ScanBuild ? BUILD_SCAN : BUILD_UE)
  ) dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(sif.tvalid),
      .s_axis_tready_o(sif.tready),
      .s_axis_tdata_i (sif.tdata),
      .s_axis_tkeep_i (sif.tkeep),
      .s_axis_tlast_i (sif.tlast),
      .s_axis_tuser_i (sif.tuser),
      .psel_i         (pif.psel),
      .penable_i      (pif.penable),
      .pwrite_i       (pif.pwrite),
      .paddr_i        (pif.paddr),
      .pwdata_i       (pif.pwdata),
      .pstrb_i        (pif.pstrb),
      .pprot_i        (pif.pprot),
      .prdata_o       (pif.prdata),
      .pready_o       (pif.pready),
      .pslverr_o      (pif.pslverr),
      .m_axi_awvalid_o(aif.awvalid),
      .m_axi_awready_i(aif.awready),
      .m_axi_awid_o   (aif.awid),
      .m_axi_awaddr_o (aif.awaddr),
      .m_axi_awlen_o  (aif.awlen),
      .m_axi_awsize_o (aif.awsize),
      .m_axi_awburst_o(aif.awburst),
      .m_axi_awcache_o(aif.awcache),
      .m_axi_awprot_o (aif.awprot),
      .m_axi_wvalid_o (aif.wvalid),
      .m_axi_wready_i (aif.wready),
      .m_axi_wdata_o  (aif.wdata),
      .m_axi_wstrb_o  (aif.wstrb),
      .m_axi_wlast_o  (aif.wlast),
      .m_axi_bvalid_i (aif.bvalid),
      .m_axi_bready_o (aif.bready),
      .m_axi_bid_i    (aif.bid),
      .m_axi_bresp_i  (aif.bresp),
      .irq_o          (pif.irq)
  );

  // ==========================================================================
  // Ports in reset
  // ==========================================================================

  // Outputs hold their reset values while rst_ni is low and for the two
  // edges the reset synchronizer takes to release.
  // The first edge is skipped because the block's flops take their reset
  // there.
  int unsigned since_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;
  end

  ResetPorts : assert property (@(posedge clk) $time > 2 * HalfPeriodPs && (!rst_n || since_release < 2) |->
      !sif.tready && pif.prdata == '0 && !pif.pready && !pif.pslverr && !aif.awvalid &&
          aif.awid == '0 && aif.awaddr == '0 && aif.awlen == 8'd3 && aif.awsize == 3'd4 &&
          aif.awburst == 2'd1 && aif.awcache == '0 && aif.awprot == '0 && !aif.wvalid &&
          aif.wdata == '0 && aif.wstrb == '1 && !aif.wlast && !aif.bready && !pif.irq)
    else $error("an output left its reset value while the block is in reset");

  // Out of reset the APB slave completes every access phase at once
  ApbNoWait : assert property (@(posedge clk) disable iff (!rst_n || since_release < 3)
      (pif.psel && pif.penable) |-> pif.pready)
    else $error("APB access phase without PREADY");

  // First cycles in which each slave is ready after a reset, for the log
  always_ff @(posedge clk) begin
    if (rst_n && since_release < 8 && pif.psel && pif.penable && pif.pready)
      $display("%0t APB access completed %0d cycles after reset release", $time, since_release);
    if (rst_n && since_release < 8 && sif.tvalid && sif.tready)
      $display("%0t stream beat accepted %0d cycles after reset release", $time, since_release);
  end

  // ==========================================================================
  // Internal probes
  // ==========================================================================

`ifndef BNG_GLS
  // Results that enter the DMA. Both cores completing in one cycle shows as
  // both result valids rising together, which no port shows.
  logic [1:0] result_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      for (int core = 0; core < 2; core++)
        if (dut.result_valid[core] && !result_valid_q[core]) result_rise[core] <= pif.cycle;
      if (dut.result_valid == 2'b11 && result_valid_q == 2'b00 && dut.result[0].detected &&
          dut.result[1].detected) begin
        both_detect_count <= both_detect_count + 1;
        both_detect_cycle <= pif.cycle;
      end
      result_valid_q <= dut.result_valid;
    end
  end

  // Counter preset. Saturation needs 2^32 events, so a test writes a
  // counter's register (value_q of bng_regs) near its limit on a falling
  // edge and lets the block count on from there. This is the only internal
  // register the testbench writes.
  for (genvar counter = 0; counter < NumCounters; counter++) begin : gen_preset
    always @(negedge clk) begin
      if (preset_request[counter]) dut.u_regs.gen_counter[counter].value_q <= preset_value;
    end
  end
`endif

  // ==========================================================================
  // Test
  // ==========================================================================

  bng_top_env        env;
  bng_top_tests      tests;
  bng_top_scan_tests scan_tests;
  bng_top_reg_tests  reg_tests;

  initial begin
    automatic string  name = plusarg_string("TEST", "single");
    automatic int     seed = plusarg_int("SEED", 7);
    automatic longint limit = longint'(plusarg_int("TIMEOUT", 1000000));

    // Mutant runs stop at the first error, because any error fails the test
    bng_log::max_errors = plusarg_int("MAX_ERRORS", bng_log::max_errors);

    env = new(rif, sif, pif, aif, longint'(seed));
    env.fw.occasion_limit = plusarg_int("OCC_LIMIT", env.fw.occasion_limit);
    tests = new(env, longint'(seed));
    scan_tests = new(env, longint'(seed), ScanBuild);
    reg_tests = new(env, longint'(seed), ScanBuild);
    env.start();
    env.cycles(5);
    rif.request = 1'b0;
    env.wait_reset_done();
    $display("TEST %s seed %0d", name, seed);

    fork
      if (bng_top_scan_tests::has(name)) scan_tests.run(name);
      else if (bng_top_reg_tests::has(name)) reg_tests.run(name);
      else tests.run(name);
      begin
        env.cycles(int'(limit));
        bng_log::error($sformatf("test did not finish in %0d cycles", limit));
      end
      env.fw.watch();
    join_any
    disable fork;

    env.cycles(20);
    $display("WAIT %s longest occasion wait %0d cycles, limit %0d", name, env.fw.longest_wait,
             env.fw.occasion_limit);
    if (env.open_count() != 0)
      bng_log::error($sformatf("%0d occasions still open at the end", env.open_count()));
    $display("TEST %s %s: %0d occasions closed, %0d records, %0d errors at cycle %0d", name,
             bng_log::errors == 0 ? "PASS" : "FAIL", env.closed_count(), env.record_count(),
             bng_log::errors, pif.cycle);
    if (bng_log::errors != 0) $fatal(1, "TEST %s FAIL", name);
    $finish;
  end

endmodule

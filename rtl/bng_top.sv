// ============================================================================
// bng_top.sv : Bingen-SCL PDCCH blind-search decoder
// ============================================================================

`include "bng_assert.svh"

module bng_top
  import bng_pkg::*;
#(
`ifdef BNG_BUILD_SCAN
    parameter build_e Build = BUILD_SCAN
`else
    parameter build_e Build = BUILD_UE
`endif
) (
    input logic clk_i,
    input logic rst_ni,

    // Soft-bit stream
    input  logic                              s_axis_tvalid_i,
    output logic                              s_axis_tready_o,
    input  logic [WORD_LLRS*STREAM_LLR_W-1:0] s_axis_tdata_i,
    input  logic [             WORD_LLRS-1:0] s_axis_tkeep_i,
    input  logic                              s_axis_tlast_i,
    input  logic [                       1:0] s_axis_tuser_i,

    // APB4 registers
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // AXI4 result writes
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [    AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [    AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,

    output logic irq_o
);

  localparam int unsigned SkippedW = SKIPPED_W;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  bng_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Signals between units
  // ==========================================================================

  // Register file and scheduler
  logic                                                 go;
  logic                                                 go_buffer;
  logic                                                 go_reuse;
  occ_config_t                                          live_cfg;
  logic                                                 abort;
  logic         [    NUM_BUFS-1:0]                      discard;
  logic                                                 go_full;
  logic         [       OCC_W-1:0]                      occasion;
  logic                                                 sched_busy;
  logic                                                 sched_pending;
  logic         [    NUM_BUFS-1:0]                      owned;
  logic         [    SkippedW-1:0]                      skipped_inc;

  // Ingress
  logic         [    NUM_BUFS-1:0]                      valid_clear;
  logic         [    NUM_BUFS-1:0]                      buffer_valid;
  logic         [    NUM_BUFS-1:0]                      filling;
  logic         [    NUM_BUFS-1:0]                      fill_start;
  logic         [    NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len;
  logic         [    NUM_BUFS-1:0]                      fill_done;
  logic                                                 overflow;
  logic                                                 dropped;
  logic                                                 abandoned;

  // CCE store read
  logic                                                 store_rd;
  logic                                                 store_rd_buffer;
  logic         [STORE_ADDR_W-1:0]                      store_rd_addr;
  store_word_t                                          store_rd_data;

  // Scheduler and rate recovery
  logic                                                 job_valid;
  job_t                                                 job;
  logic                                                 job_ready;
  logic         [    NUM_BUFS-1:0]                      rr_reading;
  logic                                                 rr_idle;

  // Channel buffer loads
  logic         [   NUM_CORES-1:0]                      load_start;
  core_job_t                                            load_job;
  logic         [   NUM_CORES-1:0]                      chan_we;
  logic         [ CHAN_ADDR_W-1:0]                      chan_addr;
  chan_word_t                                           chan_data;
  logic         [   NUM_CORES-1:0]                      load_done;
  logic         [       N_MAX-1:0]                      frozen;

  // Core results
  logic         [   NUM_CORES-1:0]                      result_valid;
  core_result_t [   NUM_CORES-1:0]                      result;
  logic         [   NUM_CORES-1:0]                      result_ready;
  logic         [   NUM_CORES-1:0]                      chan_release;
  logic         [   NUM_CORES-1:0]                      core_busy;

  // End records
  logic                                                 end_valid;
  end_info_t                                            end_info;
  logic                                                 end_ready;

  // DMA and register file
  logic         [  AXI_ADDR_W-1:6]                      ring_base;
  logic         [  RING_IDX_W-1:0]                      ring_size;
  logic         [    RING_IDX_W:0]                      ring_rd;
  logic         [  RING_IDX_W-1:0]                      ring_watermark;
  logic                                                 ring_reset;
  logic                                                 halt;
  logic         [    RING_IDX_W:0]                      ring_wr;
  logic                                                 ring_full;
  logic                                                 watermark;
  logic                                                 axi_idle;
  logic                                                 dma_idle;
  logic                                                 occ_done;
  logic                                                 axi_error;
  count_inc_t                                           dma_count;
  count_inc_t                                           count;

  // ==========================================================================
  // Register file
  // ==========================================================================

  assign count = '{
          decode: dma_count.decode,
          early: dma_count.early,
          detection: dma_count.detection,
          skipped: '0,
          dropped: dropped,
          fill_abandoned: abandoned
      };

  bng_regs #(
      .Build   (Build),
      .SkippedW(SkippedW)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .go_o            (go),
      .go_buffer_o     (go_buffer),
      .go_reuse_o      (go_reuse),
      .live_cfg_o      (live_cfg),
      .abort_o         (abort),
      .discard_o       (discard),
      .go_full_i       (go_full),
      .occasion_i      (occasion),
      .busy_i          (sched_busy),
      .pending_i       (sched_pending),
      .owned_i         (owned),
      .valid_i         (buffer_valid),
      .filling_i       (filling),
      .fill_done_i     (fill_done),
      .fill_len_i      (fill_len),
      .overflow_i      (overflow),
      .count_i         (count),
      .skipped_inc_i   (skipped_inc),
      .ring_base_o     (ring_base),
      .ring_size_o     (ring_size),
      .ring_rd_o       (ring_rd),
      .ring_watermark_o(ring_watermark),
      .ring_reset_o    (ring_reset),
      .halt_o          (halt),
      .ring_wr_i       (ring_wr),
      .ring_full_i     (ring_full),
      .watermark_i     (watermark),
      .axi_idle_i      (axi_idle),
      .dma_idle_i      (dma_idle),
      .occ_done_i      (occ_done),
      .axi_error_i     (axi_error),
      .irq_o           (irq_o)
  );

  // ==========================================================================
  // Ingress and CCE store
  // ==========================================================================

  bng_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tkeep_i   (s_axis_tkeep_i),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .owned_i          (owned),
      .valid_clear_i    (valid_clear),
      .valid_o          (buffer_valid),
      .filling_o        (filling),
      .fill_start_o     (fill_start),
      .fill_len_o       (fill_len),
      .fill_done_o      (fill_done),
      .overflow_o       (overflow),
      .dropped_o        (dropped),
      .abandoned_o      (abandoned),
      .store_rd_i       (store_rd),
      .store_rd_buffer_i(store_rd_buffer),
      .store_rd_addr_i  (store_rd_addr),
      .store_rd_data_o  (store_rd_data)
  );

  // ==========================================================================
  // Occasion commands
  // ==========================================================================

  // GO, ABORT and DISCARD are decoded from the APB access and reach the
  // end-record queue through the scheduler's start and stop, so they are
  // registered here to keep the APB decode out of that path. The live
  // configuration cannot change in the cycle between, because the next APB
  // access phase comes two cycles later at the earliest.
  logic                go_q;
  logic                go_buffer_q;
  logic                go_reuse_q;
  logic                abort_q;
  logic [NUM_BUFS-1:0] discard_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      go_q        <= 1'b0;
      go_buffer_q <= 1'b0;
      go_reuse_q  <= 1'b0;
      abort_q     <= 1'b0;
      discard_q   <= '0;
    end else begin
      go_q        <= go;
      go_buffer_q <= go_buffer;
      go_reuse_q  <= go_reuse;
      abort_q     <= abort;
      discard_q   <= discard;
    end
  end

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  bng_sched #(
      .Build   (Build),
      .SkippedW(SkippedW)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .go_i          (go_q),
      .go_buffer_i   (go_buffer_q),
      .go_reuse_i    (go_reuse_q),
      .live_cfg_i    (live_cfg),
      .abort_i       (abort_q),
      .discard_i     (discard_q),
      .go_full_o     (go_full),
      .occasion_o    (occasion),
      .busy_o        (sched_busy),
      .pending_o     (sched_pending),
      .owned_o       (owned),
      .skipped_inc_o (skipped_inc),
      .valid_clear_o (valid_clear),
      .valid_i       (buffer_valid),
      .filling_i     (filling),
      .fill_start_i  (fill_start),
      .fill_len_i    (fill_len),
      .job_valid_o   (job_valid),
      .job_o         (job),
      .job_ready_i   (job_ready),
      .rr_reading_i  (rr_reading),
      .rr_idle_i     (rr_idle),
      .chan_release_i(chan_release),
      .result_valid_i(result_valid),
      .result_ready_i(result_ready),
      .result_i      (result),
      .end_valid_o   (end_valid),
      .end_o         (end_info),
      .end_ready_i   (end_ready)
  );

  // ==========================================================================
  // Rate recovery
  // ==========================================================================

  bng_ratrec u_ratrec (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .job_ready_o      (job_ready),
      .rr_reading_o     (rr_reading),
      .rr_idle_o        (rr_idle),
      .store_rd_o       (store_rd),
      .store_rd_buffer_o(store_rd_buffer),
      .store_rd_addr_o  (store_rd_addr),
      .store_rd_data_i  (store_rd_data),
      .load_start_o     (load_start),
      .load_job_o       (load_job),
      .chan_we_o        (chan_we),
      .chan_addr_o      (chan_addr),
      .chan_data_o      (chan_data),
      .load_done_o      (load_done),
      .frozen_o         (frozen)
  );

  // ==========================================================================
  // Decoder cores
  // ==========================================================================

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    logic               trace_valid;
    sel_bcast_t         trace_sel;
    metric_t    [L-1:0] trace_metrics;

    bng_core #(
        .Build (Build),
        .CoreId(c)
    ) u_core (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .load_start_i   (load_start[c]),
        .load_job_i     (load_job),
        .chan_we_i      (chan_we[c]),
        .chan_addr_i    (chan_addr),
        .chan_data_i    (chan_data),
        .load_done_i    (load_done[c]),
        .frozen_i       (frozen),
        .result_valid_o (result_valid[c]),
        .result_o       (result[c]),
        .result_ready_i (result_ready[c]),
        .chan_release_o (chan_release[c]),
        .busy_o         (core_busy[c]),
        .trace_valid_o  (trace_valid),
        .trace_sel_o    (trace_sel),
        .trace_metrics_o(trace_metrics)
    );

    // The trace carries no function and is left to the testbench
    logic unused_trace;
    assign unused_trace = ^{trace_valid, trace_sel, trace_metrics};
  end

  // ==========================================================================
  // Result DMA
  // ==========================================================================

  bng_dma #(
      .Build(Build)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .result_ready_o  (result_ready),
      .end_valid_i     (end_valid),
      .end_i           (end_info),
      .end_ready_o     (end_ready),
      .ring_base_i     (ring_base),
      .ring_size_i     (ring_size),
      .ring_rd_i       (ring_rd),
      .ring_watermark_i(ring_watermark),
      .ring_reset_i    (ring_reset),
      .halt_i          (halt),
      .ring_wr_o       (ring_wr),
      .ring_full_o     (ring_full),
      .watermark_o     (watermark),
      .axi_idle_o      (axi_idle),
      .dma_idle_o      (dma_idle),
      .occ_done_o      (occ_done),
      .axi_error_o     (axi_error),
      .count_o         (dma_count),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Count fields that other units drive, and core status not needed here
  logic unused_top;
  assign unused_top = ^{dma_count.skipped, dma_count.dropped, dma_count.fill_abandoned, core_busy};

  `BNG_ASSERT(StoreReadOwned, store_rd |-> owned[store_rd_buffer])
  `BNG_ASSERT_KNOWN(IrqKnown, irq_o)
  `BNG_ASSERT_KNOWN(ReadyKnown, pready_o)
  `BNG_ASSERT_KNOWN(TreadyKnown, s_axis_tready_o)
  `BNG_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `BNG_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)

endmodule

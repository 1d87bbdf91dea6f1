// ============================================================================
// bng_dma.sv : result FIFO and AXI4 result ring writer
// ============================================================================

`include "bng_assert.svh"

module bng_dma
  import bng_pkg::*;
#(
    parameter build_e      Build          = BUILD_UE,
    parameter int unsigned MaxOutstanding = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Core results and scheduler end records
    input  logic         [NUM_CORES-1:0] result_valid_i,
    input  core_result_t [NUM_CORES-1:0] result_i,
    output logic         [NUM_CORES-1:0] result_ready_o,
    input  logic                         end_valid_i,
    input  end_info_t                    end_i,
    output logic                         end_ready_o,

    // Register file
    input  logic       [AXI_ADDR_W-1:6] ring_base_i,
    input  logic       [RING_IDX_W-1:0] ring_size_i,
    input  logic       [  RING_IDX_W:0] ring_rd_i,
    input  logic       [RING_IDX_W-1:0] ring_watermark_i,
    input  logic                        ring_reset_i,
    input  logic                        halt_i,
    output logic       [  RING_IDX_W:0] ring_wr_o,
    output logic                        ring_full_o,
    output logic                        watermark_o,
    output logic                        axi_idle_o,
    output logic                        dma_idle_o,
    output logic                        occ_done_o,
    output logic                        axi_error_o,
    output count_inc_t                  count_o,

    // AXI4 write master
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
    input  logic [             1:0] m_axi_bresp_i
);

  localparam int unsigned FifoCountWidth = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int unsigned OutstandingWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned BeatWidth = $clog2(RECORD_BEATS);
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(RECORD_BEATS - 1);

  typedef logic [RING_IDX_W:0] ring_ptr_t;

  function automatic ring_ptr_t ring_next(ring_ptr_t ptr, logic [RING_IDX_W-1:0] size);
    ring_ptr_t next;
    next = ptr;

    // The wrap is found on the incremented index, because a compare with
    // size - 1 let synthesis share its borrow chain with the size test of
    // ring_full_o, which then missed timing
    if (ptr[RING_IDX_W-1:0] + 1'b1 == size) begin
      next[RING_IDX_W-1:0] = '0;
      next[RING_IDX_W] = !ptr[RING_IDX_W];
    end else begin
      next[RING_IDX_W-1:0] = ptr[RING_IDX_W-1:0] + 1'b1;
    end
    return next;
  endfunction

  // ==========================================================================
  // Arbitration, core 0 then core 1 then end records
  // ==========================================================================

  logic fifo_push;
  logic fifo_pop;
  logic fifo_full;
  logic fifo_empty;
  logic [FifoCountWidth-1:0] fifo_count;
  record_t fifo_head;
  record_t push_record;

  logic active_q;
  logic [NUM_CORES-1:0] core_eligible;
  logic [NUM_CORES-1:0] core_grant;
  logic end_grant;
  logic [CORE_W-1:0] granted_core;
  core_result_t granted_result;

  // Nothing is accepted in reset. A result without a detection writes no
  // record, so it needs no FIFO slot.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_eligible[c] = active_q && result_valid_i[c] && (!result_i[c].detected || !fifo_full);
    end

    core_grant     = '0;
    granted_core   = '0;
    granted_result = result_i[0];
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (core_eligible[c]) begin
        core_grant     = '0;
        core_grant[c]  = 1'b1;
        granted_core   = CORE_W'(c);
        granted_result = result_i[c];
      end
    end

    end_grant = active_q && end_valid_i && !fifo_full && (core_eligible == '0);
  end

  assign result_ready_o = core_grant;
  assign end_ready_o = end_grant;
  assign fifo_push = end_grant || ((core_grant != '0) && granted_result.detected);

  bng_dma_format #(
      .Build(Build)
  ) u_format (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (fifo_push),
      .result_i(granted_result),
      .core_i  (granted_core),
      .end_i   (end_i),
      .is_end_i(end_grant),
      .record_o(push_record)
  );

  bng_fifo #(
      .Depth(RESULT_FIFO_DEPTH),
      .Width(RECORD_W)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push),
      .push_data_i(push_record),
      .pop_i      (fifo_pop),
      .pop_data_o (fifo_head),
      .empty_o    (fifo_empty),
      .full_o     (fifo_full),
      .count_o    (fifo_count)
  );

  // ==========================================================================
  // Counts at acceptance
  // ==========================================================================

  count_inc_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q           <= '0;
      count_q.decode    <= (core_grant != '0);
      count_q.early     <= (core_grant != '0) && granted_result.early;
      count_q.detection <= (core_grant != '0) && granted_result.detected;
    end
  end

  assign count_o = count_q;

  // ==========================================================================
  // Ring pointers and record start
  // ==========================================================================

  // issue_ptr names the slot of the next record to start, aw_ptr the next AW
  // address and wr_ptr (RING_WR) the next write response.
  ring_ptr_t issue_ptr_q;
  ring_ptr_t aw_ptr_q;
  ring_ptr_t wr_ptr_q;

  logic [FifoCountWidth-1:0] started_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] aw_todo_q;

  logic ring_room;
  logic record_start;
  logic aw_load;
  logic aw_fire;
  logic w_load;
  logic record_done;
  logic b_fire;

  // The issue pointer runs ahead of RING_WR by the records in flight, so room
  // is checked on it. The pointers are never more than RING_SIZE apart.
  assign ring_room = (ring_size_i != '0)
                  && !((issue_ptr_q[RING_IDX_W-1:0] == ring_rd_i[RING_IDX_W-1:0])
                       && (issue_ptr_q[RING_IDX_W] != ring_rd_i[RING_IDX_W]));

  assign record_start = (fifo_count > started_q) && ring_room && !halt_i && !ring_reset_i
                     && (outstanding_q < OutstandingWidth'(MaxOutstanding));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
      aw_ptr_q    <= '0;
      wr_ptr_q    <= '0;
    end else if (ring_reset_i) begin
      issue_ptr_q <= '0;
      aw_ptr_q    <= '0;
      wr_ptr_q    <= '0;
    end else begin
      if (record_start) begin
        issue_ptr_q <= ring_next(issue_ptr_q, ring_size_i);
      end
      if (aw_load) begin
        aw_ptr_q <= ring_next(aw_ptr_q, ring_size_i);
      end
      if (b_fire) begin
        wr_ptr_q <= ring_next(wr_ptr_q, ring_size_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= '0;
      outstanding_q <= '0;
      aw_todo_q     <= '0;
    end else begin
      started_q     <= started_q + FifoCountWidth'(record_start) - FifoCountWidth'(record_done);
      outstanding_q <= outstanding_q + OutstandingWidth'(record_start) - OutstandingWidth'(b_fire);
      aw_todo_q     <= aw_todo_q + OutstandingWidth'(record_start) - OutstandingWidth'(aw_load);
    end
  end

  // ==========================================================================
  // Write address channel
  // ==========================================================================

  logic awvalid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;

  assign aw_fire = awvalid_q && m_axi_awready_i;
  assign aw_load = (aw_todo_q != '0) && (!awvalid_q || m_axi_awready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
      awaddr_q  <= {ring_base_i + (AXI_ADDR_W - 6)'(aw_ptr_q[RING_IDX_W-1:0]), 6'b0};
    end else if (aw_fire) begin
      awvalid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awid_o    = '0;
  assign m_axi_awlen_o   = 8'(RECORD_BEATS - 1);
  assign m_axi_awsize_o  = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o  = '0;

  // ==========================================================================
  // Write data channel
  // ==========================================================================

  // Beats are copied from the FIFO head into the output register, and the head
  // is popped as its last beat is copied.
  logic wvalid_q;
  logic wlast_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [BeatWidth-1:0] beat_q;
  logic head_is_end;

  assign w_load = (started_q != '0) && (!wvalid_q || m_axi_wready_i);
  assign record_done = w_load && (beat_q == LastBeat);
  assign fifo_pop = record_done;
  assign head_is_end = (fifo_head[0][7:0] == REC_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wlast_q  <= 1'b0;
      wdata_q  <= '0;
      beat_q   <= '0;
    end else if (w_load) begin
      wvalid_q <= 1'b1;
      wlast_q  <= (beat_q == LastBeat);
      wdata_q  <= fifo_head[4*beat_q+:4];
      beat_q   <= beat_q + 1'b1;
    end else if (m_axi_wready_i) begin
      wvalid_q <= 1'b0;
    end
  end

  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wlast_o  = wlast_q;
  assign m_axi_wdata_o  = wdata_q;
  assign m_axi_wstrb_o  = '1;

  // ==========================================================================
  // Write response channel
  // ==========================================================================

  logic end_queue_empty;
  logic end_queue_full;
  logic [OutstandingWidth-1:0] end_queue_count;
  logic response_is_end;
  logic occ_done_q;
  logic axi_error_q;

  assign b_fire = m_axi_bvalid_i && active_q;

  // One bit per record in flight, in burst order, marks the end records
  bng_fifo #(
      .Depth(MaxOutstanding),
      .Width(1)
  ) u_end_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (record_done),
      .push_data_i(head_is_end),
      .pop_i      (b_fire),
      .pop_data_o (response_is_end),
      .empty_o    (end_queue_empty),
      .full_o     (end_queue_full),
      .count_o    (end_queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      occ_done_q  <= 1'b0;
      axi_error_q <= 1'b0;
    end else begin
      active_q    <= 1'b1;
      occ_done_q  <= b_fire && response_is_end;
      axi_error_q <= b_fire && m_axi_bresp_i[1];
    end
  end

  assign m_axi_bready_o = active_q;
  assign occ_done_o     = occ_done_q;
  assign axi_error_o    = axi_error_q;

  // ==========================================================================
  // Ring status
  // ==========================================================================

  logic [RING_IDX_W-1:0] unread;
  logic                  watermark_q;

  always_comb begin
    unread = wr_ptr_q[RING_IDX_W-1:0] - ring_rd_i[RING_IDX_W-1:0];
    if (wr_ptr_q[RING_IDX_W] != ring_rd_i[RING_IDX_W]) begin
      unread = unread + ring_size_i;
    end
  end

  assign ring_wr_o = wr_ptr_q;
  assign ring_full_o = (ring_size_i == '0)
                    || ((wr_ptr_q[RING_IDX_W-1:0] == ring_rd_i[RING_IDX_W-1:0])
                        && (wr_ptr_q[RING_IDX_W] != ring_rd_i[RING_IDX_W]));
  assign axi_idle_o = (outstanding_q == '0);
  assign dma_idle_o = fifo_empty && (outstanding_q == '0);

  // The level is registered so that the path from the RING_RD and
  // RING_WATERMARK flops in bng_regs ends here rather than back in bng_regs.
  // IRQ_STATUS.WATERMARK therefore follows the unread count one cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= 1'b0;
    end else begin
      watermark_q <= (ring_watermark_i != '0) && (unread >= ring_watermark_i);
    end
  end

  assign watermark_o = watermark_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_axi;
  assign unused_axi = ^{
          m_axi_bid_i, m_axi_bresp_i[0], end_queue_full, end_queue_empty, end_queue_count
      };

`ifdef BNG_ASSERT_ON
  // Bursts whose address or last beat was accepted and whose response has not returned
  logic [OutstandingWidth-1:0] aw_done_q;
  logic [OutstandingWidth-1:0] w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= '0;
      w_done_q  <= '0;
    end else begin
      aw_done_q <= aw_done_q + OutstandingWidth'(aw_fire) - OutstandingWidth'(b_fire);
      w_done_q  <= w_done_q + OutstandingWidth'(wvalid_q && m_axi_wready_i && wlast_q)
                 - OutstandingWidth'(b_fire);
    end
  end

  `BNG_ASSERT(ResponseAfterBurst, b_fire |-> ((aw_done_q != '0) && (w_done_q != '0)))
`endif

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_checks
    `BNG_ASSERT_STABLE(ResultStable, result_valid_i[c], result_ready_o[c], result_i[c])
    `BNG_ASSERT(ResultFromOwnCore, result_valid_i[c] |-> (result_i[c].job.core == CORE_W'(c)))
  end

  // A record of another core never enters the FIFO while core 0 offers a
  // result, so core 0 goes first when two cores finish in one cycle
  `BNG_ASSERT(CoreZeroQueuedFirst,
              (fifo_push && !end_grant && (granted_core != '0)) |-> !result_valid_i[0])

  `BNG_ASSERT_STABLE(EndStable, end_valid_i, end_ready_o, end_i)
  `BNG_ASSERT_STABLE(AwStable, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o)
  `BNG_ASSERT_STABLE(WStable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `BNG_ASSERT(OutstandingBounded, outstanding_q <= OutstandingWidth'(MaxOutstanding))
  `BNG_ASSERT(StartedInFifo, started_q <= fifo_count)
  `BNG_ASSERT(AwTodoInFlight, aw_todo_q <= outstanding_q)
  `BNG_ASSERT(NoIssueWhenHalted, (halt_i && !ring_reset_i) |=> $stable(issue_ptr_q))
  `BNG_ASSERT(RingResetWhenIdle, ring_reset_i |-> (outstanding_q == '0))
  `BNG_ASSERT(ResponseExpected, b_fire |-> !end_queue_empty)
  `BNG_ASSERT(RingNeverOverfilled, (ring_size_i != '0) |-> (unread <= ring_size_i))
  `BNG_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `BNG_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  `BNG_ASSERT_KNOWN(BValidKnown, m_axi_bvalid_i)
  `BNG_ASSERT_KNOWN(WatermarkKnown, watermark_o)

endmodule

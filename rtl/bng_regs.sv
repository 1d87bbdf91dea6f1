// ============================================================================
// bng_regs.sv : APB4 register file, counters and interrupt
// ============================================================================

`include "bng_assert.svh"

module bng_regs
  import bng_pkg::*;
#(
    parameter build_e      Build    = BUILD_UE,
    parameter int unsigned SkippedW = SKIPPED_W
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Scheduler
    output logic                       go_o,
    output logic                       go_buffer_o,
    output logic                       go_reuse_o,
    output occ_config_t                live_cfg_o,
    output logic                       abort_o,
    output logic        [NUM_BUFS-1:0] discard_o,
    input  logic                       go_full_i,
    input  logic        [   OCC_W-1:0] occasion_i,
    input  logic                       busy_i,
    input  logic                       pending_i,
    input  logic        [NUM_BUFS-1:0] owned_i,

    // Ingress
    input logic [NUM_BUFS-1:0]                      valid_i,
    input logic [NUM_BUFS-1:0]                      filling_i,
    input logic [NUM_BUFS-1:0]                      fill_done_i,
    input logic [NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len_i,
    input logic                                     overflow_i,

    // Counter increments from the DMA and ingress, skipped jobs from the scheduler
    input count_inc_t                count_i,
    input logic       [SkippedW-1:0] skipped_inc_i,

    // DMA
    output logic [AXI_ADDR_W-1:RING_BASE_LSB] ring_base_o,
    output logic [            RING_IDX_W-1:0] ring_size_o,
    output logic [              RING_IDX_W:0] ring_rd_o,
    output logic [            RING_IDX_W-1:0] ring_watermark_o,
    output logic                              ring_reset_o,
    output logic                              halt_o,
    input  logic [              RING_IDX_W:0] ring_wr_i,
    input  logic                              ring_full_i,
    input  logic                              watermark_i,
    input  logic                              axi_idle_i,
    input  logic                              dma_idle_i,
    input  logic                              occ_done_i,
    input  logic                              axi_error_i,

    output logic irq_o
);

  localparam int unsigned ByteIdxWidth = $clog2(APB_STRB_W);
  localparam int unsigned WordAddrWidth = APB_ADDR_W - ByteIdxWidth;
  localparam int unsigned CandIdxWidth = $clog2(NUM_CAND);
  localparam int unsigned NumCounters = 6;
  localparam int unsigned CounterIdxWidth = $clog2(NumCounters);
  localparam int unsigned CceLlrsStepWidth = $clog2(CCE_LLRS_STEP);
  localparam int unsigned CountAmountWidth = SkippedW;
  localparam int unsigned RingPosWidth = RING_IDX_W + 1;
  localparam logic [AL_LOG2_W-1:0] AlLog2Max = AL_LOG2_W'(NUM_AL - 1);

  localparam int unsigned CntDecodes = 0;
  localparam int unsigned CntEarly = 1;
  localparam int unsigned CntSkipped = 2;
  localparam int unsigned CntDetections = 3;
  localparam int unsigned CntDropped = 4;
  localparam int unsigned CntAbandoned = 5;

  localparam logic [CCE_W-1:0] NCceMax = CCE_W'(CCE_MAX);
  localparam logic [A_W-1:0] SizeReset = A_W'(A_MIN);

  // RNTI and candidate registers belong to the ue build, scan registers to
  // the scan build
  localparam bit UeRegs = (Build == BUILD_UE);
  localparam bit ScanRegs = (Build == BUILD_SCAN);

  localparam logic [NUM_AL-1:0] ScanAlMaskReset = '1;
  localparam logic [NUM_SIZES-1:0] ScanSizeMaskReset = NUM_SIZES'(1);
  localparam scan_pos_t ScanStartReset = '{al_log2: AlLog2Max, cce: '0, size_idx: '0};

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                                     halt_q;
  logic         [                 IRQ_W-1:0]                irq_latched_q;
  logic         [                 IRQ_W-1:0]                irq_enable_q;
  logic                                                     irq_q;
  logic         [            CCE_LLRS_W-1:0]                cce_llrs_q;
  logic         [                 CCE_W-1:0]                n_cce_q;
  logic         [             NUM_SIZES-1:0][      A_W-1:0] size_q;
  logic         [AXI_ADDR_W-1:RING_BASE_LSB]                ring_base_q;
  logic         [            RING_IDX_W-1:0]                ring_size_q;
  logic         [              RING_IDX_W:0]                ring_rd_q;
  logic         [            RING_IDX_W-1:0]                ring_watermark_q;
  logic         [           NumCounters-1:0][COUNTER_W-1:0] counter;

  rnti_table_t                                              rntis;
  cand_desc_t   [              NUM_CAND-1:0]                cands;
  logic         [                NUM_AL-1:0]                scan_al_mask;
  logic         [             NUM_SIZES-1:0]                scan_size_mask;
  logic         [              MARGIN_W-2:0]                scan_threshold;
  scan_pos_t                                                scan_start;

  // ==========================================================================
  // Address decode, setup phase
  // ==========================================================================

  // The address, the value checks and the read data are decoded in the
  // setup phase and registered, so the access phase sees short paths and
  // completes without wait states.
  logic                                                     ready_q;
  logic                                                     access;
  logic                                                     write;
  logic         [         WordAddrWidth-1:0]                word_addr;
  logic         [          CandIdxWidth-1:0]                cand_idx;
  logic         [            SIZE_IDX_W-1:0]                table_idx;
  logic         [       CounterIdxWidth-1:0]                counter_idx;

  regs_select_t                                             sel;
  regs_select_t                                             sel_q;
  logic                                                     mapped;
  logic                                                     mapped_q;
  logic                                                     read_only;
  logic                                                     read_only_q;
  logic                                                     value_ok;
  logic                                                     value_ok_q;
  logic         [            APB_DATA_W-1:0]                read_data;
  logic         [            APB_DATA_W-1:0]                read_data_q;

  // Transfers complete from the first cycle after reset, without wait states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o    = ready_q;
  assign access      = psel_i && penable_i && ready_q;
  assign write       = access && pwrite_i;
  assign word_addr   = paddr_i[APB_ADDR_W-1:ByteIdxWidth];
  assign cand_idx    = paddr_i[CandIdxWidth+ByteIdxWidth-1:ByteIdxWidth];
  assign table_idx   = paddr_i[SIZE_IDX_W+ByteIdxWidth-1:ByteIdxWidth];
  assign counter_idx = paddr_i[CounterIdxWidth+ByteIdxWidth-1:ByteIdxWidth];

  function automatic logic at(logic [WordAddrWidth-1:0] addr, logic [APB_ADDR_W-1:0] reg_addr);
    return {addr, ByteIdxWidth'(0)} == reg_addr;
  endfunction

  always_comb begin
    sel = '0;
    sel.id = at(word_addr, REG_ID);
    sel.build = at(word_addr, REG_BUILD);
    sel.ctrl = at(word_addr, REG_CTRL);
    sel.go = at(word_addr, REG_GO);
    sel.status = at(word_addr, REG_STATUS);
    sel.irq_status = at(word_addr, REG_IRQ_STATUS);
    sel.irq_enable = at(word_addr, REG_IRQ_ENABLE);
    sel.occasion = at(word_addr, REG_OCCASION);
    sel.cce_llrs = at(word_addr, REG_CCE_LLRS);
    sel.n_cce = at(word_addr, REG_N_CCE);
    sel.fill_len0 = at(word_addr, REG_FILL_LEN0);
    sel.fill_len1 = at(word_addr, REG_FILL_LEN1);
    sel.scan_al = at(word_addr, REG_SCAN_AL_MASK);
    sel.scan_size = at(word_addr, REG_SCAN_SIZE_MASK);
    sel.scan_threshold = at(word_addr, REG_SCAN_THRESHOLD);
    sel.scan_start = at(word_addr, REG_SCAN_START);
    sel.ring_base = at(word_addr, REG_RING_BASE);
    sel.ring_size = at(word_addr, REG_RING_SIZE);
    sel.ring_wr = at(word_addr, REG_RING_WR);
    sel.ring_rd = at(word_addr, REG_RING_RD);
    sel.ring_watermark = at(word_addr, REG_RING_WATERMARK);

    // Four-entry tables and the counter block
    sel.size = (word_addr[WordAddrWidth-1:SIZE_IDX_W]
        == REG_SIZE0[APB_ADDR_W-1:SIZE_IDX_W+ByteIdxWidth]);
    sel.rnti = (word_addr[WordAddrWidth-1:SIZE_IDX_W]
        == REG_RNTI0[APB_ADDR_W-1:SIZE_IDX_W+ByteIdxWidth]);
    sel.counter = (word_addr[WordAddrWidth-1:CounterIdxWidth]
        == REG_CNT_DECODES[APB_ADDR_W-1:CounterIdxWidth+ByteIdxWidth])
        && (int'(counter_idx) < NumCounters);

    // Candidate table, 48 words from CAND0
    sel.cand           = (word_addr[WordAddrWidth-1:CandIdxWidth]
        == REG_CAND0[APB_ADDR_W-1:CandIdxWidth+ByteIdxWidth]) && (int'(cand_idx) < NUM_CAND);
  end

  // ==========================================================================
  // Access checks
  // ==========================================================================

  logic                        sel_scan_any;
  logic       [CCE_LLRS_W-1:0] wdata_cce_llrs;
  logic       [     CCE_W-1:0] wdata_n_cce;
  logic       [       A_W-1:0] wdata_size;
  cand_desc_t                  wdata_cand;
  scan_pos_t                   wdata_scan_start;
  logic       [  RING_IDX_W:0] wdata_ring_rd;

  assign sel_scan_any = sel.scan_al || sel.scan_size || sel.scan_threshold || sel.scan_start;

  assign mapped = (paddr_i[ByteIdxWidth-1:0] == '0) && (sel.id || sel.build || sel.ctrl || sel.go
      || sel.status || sel.irq_status || sel.irq_enable || sel.occasion || sel.cce_llrs
      || sel.n_cce || sel.fill_len0 || sel.fill_len1 || sel.size || sel.ring_base
      || sel.ring_size || sel.ring_wr || sel.ring_rd || sel.ring_watermark || sel.counter
      || ((sel.rnti || sel.cand) && UeRegs) || (sel_scan_any && ScanRegs));

  assign read_only = sel.id || sel.build || sel.status || sel.occasion || sel.fill_len0
      || sel.fill_len1 || sel.ring_wr;

  assign wdata_cce_llrs = pwdata_i[CCE_LLRS_W-1:0];
  assign wdata_n_cce = pwdata_i[CCE_W-1:0];
  assign wdata_size = pwdata_i[A_W-1:0];
  assign wdata_cand = '{
          size_mask: pwdata_i[CAND_SIZES_LSB+:NUM_SIZES],
          al_log2: pwdata_i[CAND_AL_LSB+:AL_LOG2_W],
          first_cce: pwdata_i[CAND_CCE_LSB+:CCE_W]
      };
  assign wdata_scan_start = pwdata_i[$bits(scan_pos_t)-1:0];
  assign wdata_ring_rd = pwdata_i[RING_IDX_W:0];

  // A new RING_RD must lie between the current RING_RD and RING_WR, counting
  // wrap bits. Positions are unwrapped to [0, 2 x RING_SIZE) and compared on
  // that circle.
  logic [RingPosWidth-1:0] rd_pos;
  logic [RingPosWidth-1:0] rd_new_pos;
  logic [RingPosWidth-1:0] wr_pos;
  logic                    rd_step_ok;

  function automatic logic [RingPosWidth-1:0] ring_pos(logic [RING_IDX_W:0] ptr,
                                                       logic [RING_IDX_W-1:0] size);
    return RingPosWidth'(ptr[RING_IDX_W-1:0]) + (ptr[RING_IDX_W] ? RingPosWidth'(size) : '0);
  endfunction

  assign rd_pos = ring_pos(ring_rd_q, ring_size_q);
  assign rd_new_pos = ring_pos(wdata_ring_rd, ring_size_q);
  assign wr_pos = ring_pos(ring_wr_i, ring_size_q);
  assign rd_step_ok = (rd_pos <= wr_pos) ? (rd_new_pos >= rd_pos && rd_new_pos <= wr_pos)
                                         : (rd_new_pos >= rd_pos || rd_new_pos <= wr_pos);

  always_comb begin
    value_ok = 1'b1;
    if (sel.cce_llrs) begin
      value_ok = (wdata_cce_llrs >= CCE_LLRS_W'(CCE_LLRS_MIN))
          && (wdata_cce_llrs <= CCE_LLRS_W'(CCE_LLRS_MAX))
          && (wdata_cce_llrs[CceLlrsStepWidth-1:0] == '0);
    end else if (sel.n_cce) begin
      value_ok = (wdata_n_cce <= NCceMax);
    end else if (sel.size) begin
      value_ok = (wdata_size >= A_W'(A_MIN)) && (wdata_size <= A_W'(A_MAX));
    end else if (sel.cand) begin
      value_ok = (wdata_cand.al_log2 <= AlLog2Max);
    end else if (sel.scan_start) begin
      value_ok = (wdata_scan_start.al_log2 <= AlLog2Max);
    end else if (sel.ring_rd) begin
      value_ok = (wdata_ring_rd[RING_IDX_W-1:0] < ring_size_q) && rd_step_ok;
    end
  end

  // ==========================================================================
  // Read data, setup phase
  // ==========================================================================

  logic [APB_DATA_W-1:0] status;

  // Tables padded to a power of two, so that unused indices read 0
  logic [2**CounterIdxWidth-1:0][COUNTER_W-1:0] counter_padded;
  cand_desc_t [2**CandIdxWidth-1:0] cand_padded;

  assign counter_padded = $bits(counter_padded)'(counter);
  assign cand_padded = $bits(cand_padded)'(cands);

  always_comb begin
    status = '0;
    status[STATUS_BUSY] = busy_i;
    status[STATUS_PENDING] = pending_i;
    status[STATUS_VALID1:STATUS_VALID0] = valid_i;
    status[STATUS_OWNED1:STATUS_OWNED0] = owned_i;
    status[STATUS_FILL_DONE1:STATUS_FILL_DONE0] = fill_done_i;
    status[STATUS_FILLING1:STATUS_FILLING0] = filling_i;
    status[STATUS_AXI_IDLE] = axi_idle_i;
    status[STATUS_RING_FULL] = ring_full_i;
    status[STATUS_GO_FULL] = go_full_i;
    status[STATUS_HALTED] = halt_q && axi_idle_i;
  end

  always_comb begin
    read_data = '0;
    case (1'b1)
      sel.id:             read_data = BNG_ID;
      sel.build: begin
        read_data[BUILD_VARIANT] = ScanRegs;
        read_data[BUILD_CORES_LSB+:BUILD_CORES_W] = BUILD_CORES_W'(NUM_CORES);
        read_data[BUILD_VERSION_LSB+:$bits(BNG_VERSION)] = BNG_VERSION;
      end
      sel.ctrl:           read_data[CTRL_HALT] = halt_q;
      sel.status:         read_data = status;
      sel.irq_status: begin
        read_data[IRQ_W-1:0]     = irq_latched_q;
        read_data[IRQ_WATERMARK] = watermark_i;
      end
      sel.irq_enable:     read_data[IRQ_W-1:0] = irq_enable_q;
      sel.occasion:       read_data[OCC_W-1:0] = occasion_i;
      sel.cce_llrs:       read_data[CCE_LLRS_W-1:0] = cce_llrs_q;
      sel.n_cce:          read_data[CCE_W-1:0] = n_cce_q;
      sel.fill_len0:      read_data[STORE_LLR_IDX_W-1:0] = fill_len_i[0];
      sel.fill_len1:      read_data[STORE_LLR_IDX_W-1:0] = fill_len_i[1];
      sel.size:           read_data[A_W-1:0] = size_q[table_idx];
      sel.rnti: begin
        read_data[RNTI_W-1:0] = rntis.value[table_idx];
        read_data[RNTI_VALID] = rntis.valid[table_idx];
      end
      sel.scan_al:        read_data[NUM_AL-1:0] = scan_al_mask;
      sel.scan_size:      read_data[NUM_SIZES-1:0] = scan_size_mask;
      sel.scan_threshold: read_data[MARGIN_W-2:0] = scan_threshold;
      sel.scan_start:     read_data[$bits(scan_pos_t)-1:0] = scan_start;
      sel.ring_base:      read_data[AXI_ADDR_W-1:RING_BASE_LSB] = ring_base_q;
      sel.ring_size:      read_data[RING_IDX_W-1:0] = ring_size_q;
      sel.ring_wr:        read_data[RING_IDX_W:0] = ring_wr_i;
      sel.ring_rd:        read_data[RING_IDX_W:0] = ring_rd_q;
      sel.ring_watermark: read_data[RING_IDX_W-1:0] = ring_watermark_q;
      sel.counter:        read_data = counter_padded[counter_idx];
      sel.cand: begin
        read_data[CAND_CCE_LSB+:CCE_W]       = cand_padded[cand_idx].first_cce;
        read_data[CAND_AL_LSB+:AL_LOG2_W]    = cand_padded[cand_idx].al_log2;
        read_data[CAND_SIZES_LSB+:NUM_SIZES] = cand_padded[cand_idx].size_mask;
      end
      default:            read_data = '0;
    endcase
  end

  // Sampled every cycle. The address is stable from setup to the end of the
  // access, so the access phase sees its own transfer's decode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q       <= '0;
      mapped_q    <= 1'b0;
      read_only_q <= 1'b0;
      value_ok_q  <= 1'b0;
      read_data_q <= '0;
    end else begin
      sel_q       <= sel;
      mapped_q    <= mapped;
      read_only_q <= read_only;
      value_ok_q  <= value_ok;
      read_data_q <= read_data;
    end
  end

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic refused;
  logic ring_idle;
  logic ring_write;
  logic error;
  logic write_ok;

  // Writes that depend on the state of other units are judged in the access
  // cycle. A ring of size 0 never starts a burst, so the first ring set-up is
  // accepted even when results already wait for it.
  assign ring_idle = dma_idle_i || (ring_size_q == '0 && axi_idle_i);
  assign ring_write = write && (sel_q.ring_base || sel_q.ring_size);
  assign refused = (sel_q.go && go_full_i) || ((sel_q.ring_base || sel_q.ring_size) && !ring_idle);

  assign error = access && (!mapped_q || (pwrite_i && (read_only_q || !value_ok_q || refused)));
  assign pslverr_o = error;

  // Only GO and the ring set-up can be refused by state, and they check it
  // themselves. Every other write follows from the registered checks alone,
  // which keeps the state of other units off the many write enables.
  assign write_ok = write && mapped_q && !read_only_q && value_ok_q;

  // Read data is driven only in a completed read without error
  assign prdata_o = (access && !pwrite_i && !error) ? read_data_q : '0;

  // ==========================================================================
  // Pulses to the scheduler and DMA
  // ==========================================================================

  assign go_o = write_ok && sel_q.go && !go_full_i;
  assign go_buffer_o = pwdata_i[GO_BUFFER];
  assign go_reuse_o = pwdata_i[GO_REUSE];
  assign abort_o = write_ok && sel_q.ctrl && pwdata_i[CTRL_ABORT];
  assign discard_o[0] = write_ok && sel_q.ctrl && pwdata_i[CTRL_DISCARD0];
  assign discard_o[1] = write_ok && sel_q.ctrl && pwdata_i[CTRL_DISCARD1];
  assign ring_reset_o = write_ok && ring_write && ring_idle;

  // ==========================================================================
  // Control and ring registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q           <= 1'b0;
      irq_enable_q     <= '0;
      ring_base_q      <= '0;
      ring_size_q      <= '0;
      ring_rd_q        <= '0;
      ring_watermark_q <= '0;
    end else if (write_ok) begin
      if (sel_q.ctrl) begin
        halt_q <= pwdata_i[CTRL_HALT];
      end
      if (sel_q.irq_enable) begin
        irq_enable_q <= pwdata_i[IRQ_W-1:0];
      end
      if (ring_reset_o && sel_q.ring_base) begin
        ring_base_q <= pwdata_i[AXI_ADDR_W-1:RING_BASE_LSB];
      end
      if (ring_reset_o && sel_q.ring_size) begin
        ring_size_q <= pwdata_i[RING_IDX_W-1:0];
      end

      // A new ring starts empty, so the read pointer follows the DMA write pointer back to 0
      if (ring_reset_o) begin
        ring_rd_q <= '0;
      end else if (sel_q.ring_rd) begin
        ring_rd_q <= wdata_ring_rd;
      end
      if (sel_q.ring_watermark) begin
        ring_watermark_q <= pwdata_i[RING_IDX_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Live occasion configuration
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cce_llrs_q <= CCE_LLRS_W'(CCE_LLRS_RESET);
      n_cce_q    <= '0;
      size_q     <= {NUM_SIZES{SizeReset}};
    end else if (write_ok) begin
      if (sel_q.cce_llrs) begin
        cce_llrs_q <= wdata_cce_llrs;
      end
      if (sel_q.n_cce) begin
        n_cce_q <= wdata_n_cce;
      end
      if (sel_q.size) begin
        size_q[table_idx] <= wdata_size;
      end
    end
  end

  // RNTIs and candidates exist in the ue build only, scan settings in the scan
  // build only. Each reads as 0 in the configuration of the other build.
  if (UeRegs) begin : gen_ue_regs
    rnti_table_t                rnti_q;
    cand_desc_t  [NUM_CAND-1:0] cand_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rnti_q <= '0;
        cand_q <= '0;
      end else if (write_ok) begin
        if (sel_q.rnti) begin
          rnti_q.value[table_idx] <= pwdata_i[RNTI_W-1:0];
          rnti_q.valid[table_idx] <= pwdata_i[RNTI_VALID];
        end
        if (sel_q.cand) begin
          cand_q[cand_idx] <= wdata_cand;
        end
      end
    end

    assign rntis          = rnti_q;
    assign cands          = cand_q;
    assign scan_al_mask   = '0;
    assign scan_size_mask = '0;
    assign scan_threshold = '0;
    assign scan_start     = '0;
  end else begin : gen_scan_regs
    logic      [   NUM_AL-1:0] scan_al_mask_q;
    logic      [NUM_SIZES-1:0] scan_size_mask_q;
    logic      [ MARGIN_W-2:0] scan_threshold_q;
    scan_pos_t                 scan_start_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scan_al_mask_q   <= ScanAlMaskReset;
        scan_size_mask_q <= ScanSizeMaskReset;
        scan_threshold_q <= '0;
        scan_start_q     <= ScanStartReset;
      end else if (write_ok) begin
        if (sel_q.scan_al) begin
          scan_al_mask_q <= pwdata_i[NUM_AL-1:0];
        end
        if (sel_q.scan_size) begin
          scan_size_mask_q <= pwdata_i[NUM_SIZES-1:0];
        end
        if (sel_q.scan_threshold) begin
          scan_threshold_q <= pwdata_i[MARGIN_W-2:0];
        end
        if (sel_q.scan_start) begin
          scan_start_q <= wdata_scan_start;
        end
      end
    end

    assign rntis          = '0;
    assign cands          = '0;
    assign scan_al_mask   = scan_al_mask_q;
    assign scan_size_mask = scan_size_mask_q;
    assign scan_threshold = scan_threshold_q;
    assign scan_start     = scan_start_q;
  end

  assign live_cfg_o = '{
          cce_llrs: cce_llrs_q,
          n_cce: n_cce_q,
          sizes: size_q,
          rntis: rntis,
          scan_al_mask: scan_al_mask,
          scan_size_mask: scan_size_mask,
          scan_threshold: scan_threshold,
          scan_start: scan_start,
          cands: cands
      };

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [NumCounters-1:0][CountAmountWidth-1:0] count_amount;

  assign count_amount[CntDecodes]    = CountAmountWidth'(count_i.decode);
  assign count_amount[CntEarly]      = CountAmountWidth'(count_i.early);
  assign count_amount[CntSkipped]    = skipped_inc_i;
  assign count_amount[CntDetections] = CountAmountWidth'(count_i.detection);
  assign count_amount[CntDropped]    = CountAmountWidth'(count_i.dropped);
  assign count_amount[CntAbandoned]  = CountAmountWidth'(count_i.fill_abandoned);

  for (genvar i = 0; i < NumCounters; i++) begin : gen_counter
    logic                 clear;
    logic [  COUNTER_W:0] sum;
    logic [COUNTER_W-1:0] value_q;

    // A write clears the counter and the same cycle's increment is kept, so no event is lost
    assign clear = write_ok && sel_q.counter && (int'(counter_idx) == i);
    assign sum   = {1'b0, clear ? {COUNTER_W{1'b0}} : value_q} + (COUNTER_W + 1)'(count_amount[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (clear || (count_amount[i] != '0)) begin
        value_q <= sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
      end
    end

    assign counter[i] = value_q;

`ifdef BNG_ASSERT_ON
    // Checks against the previous value
    // The history is kept in registers and compared within one cycle,
    // because in a |=> or $past property Verilator 5.052 gives every
    // instance of this loop the sampled history of the first counter.
    logic [COUNTER_W-1:0] previous_q;
    logic                 cleared_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_q <= '0;
        cleared_q  <= 1'b1;
      end else begin
        previous_q <= value_q;
        cleared_q  <= clear;
      end
    end

    `BNG_ASSERT(Saturates, (previous_q == '1 && !cleared_q) |-> value_q == '1)
    `BNG_ASSERT(NeverWraps, cleared_q || value_q >= previous_q)
`endif
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_OCC_DONE] = occ_done_i;
    irq_set[IRQ_ERROR] = axi_error_i;
    irq_set[IRQ_OVERFLOW] = overflow_i;
    irq_set[IRQ_DROPPED] = count_i.dropped;

    // WATERMARK is a level from the DMA and has no clear
    irq_clear = '0;
    if (write_ok && sel_q.irq_status) begin
      irq_clear = pwdata_i[IRQ_W-1:0];
      irq_clear[IRQ_WATERMARK] = 1'b0;
    end

    irq_status = irq_latched_q;
    irq_status[IRQ_WATERMARK] = watermark_i;
  end

  // A set in the cycle of a clear wins, so the event is not lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_latched_q <= '0;
      irq_q         <= 1'b0;
    end else begin
      irq_latched_q <= (irq_latched_q & ~irq_clear) | irq_set;
      irq_q         <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o            = irq_q;

  // ==========================================================================
  // Outputs to the DMA
  // ==========================================================================

  assign ring_base_o      = ring_base_q;
  assign ring_size_o      = ring_size_q;
  assign ring_rd_o        = ring_rd_q;
  assign ring_watermark_o = ring_watermark_q;
  assign halt_o           = halt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Strobes, protection, reserved write bits and the fields of the other
  // build. Skipped jobs come from the scheduler on their own input.
  logic unused_inputs;
  assign unused_inputs = ^{pstrb_i, pprot_i, pwdata_i, wdata_cand, wdata_scan_start, count_i.skipped};

  `BNG_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `BNG_ASSERT(ApbSetupThenAccess, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `BNG_ASSERT(ApbStableInAccess, (psel_i && penable_i) |-> ($stable(paddr_i) && $stable(pwrite_i)
                                 && $stable(pwdata_i)))
  `BNG_ASSERT(DecodeOfThisTransfer, access |-> sel_q == sel)

  // A transfer held over reset is decoded in its last wait cycle, which is
  // out of reset, and completes in the next one. No transfer waits longer.
  `BNG_ASSERT(DecodedOnBus, access |-> $past(psel_i))
  `BNG_ASSERT(ReadyAfterFirstCycle, $past(rst_ni) |-> pready_o)
  `BNG_ASSERT(ErroredWriteNoEffect, (write && error) |=> $stable({halt_q, irq_enable_q,
                                                                  ring_base_q, ring_size_q,
                                                                  ring_rd_q, ring_watermark_q}))
  `BNG_ASSERT(
      OtherBuildRefused,
      (access && (((sel_q.rnti || sel_q.cand) && ScanRegs) || ((sel_q.scan_al || sel_q.scan_size || sel_q.scan_threshold || sel_q.scan_start) && UeRegs))) |-> pslverr_o)
  `BNG_ASSERT(RingRdBelowSize, (ring_size_q != '0) |-> (ring_rd_q[RING_IDX_W-1:0] < ring_size_q))
  `BNG_ASSERT(
      RingRdNotPastWr,
      (ring_size_q != '0) |-> ((rd_pos <= wr_pos) ? (wr_pos - rd_pos <= RingPosWidth'(ring_size_q)) : (rd_pos - wr_pos >= RingPosWidth'(ring_size_q))))
  `BNG_ASSERT_ONEHOT0(OneSelect, sel)
  `BNG_ASSERT_KNOWN(ReadyKnown, pready_o)
  `BNG_ASSERT_KNOWN(ErrorKnown, pslverr_o)
  `BNG_ASSERT_KNOWN(GoKnown, go_o)
  `BNG_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule

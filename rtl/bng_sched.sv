// ============================================================================
// bng_sched.sv : blind-search scheduler
// ============================================================================

`include "bng_assert.svh"

module bng_sched
  import bng_pkg::*;
#(
    parameter build_e      Build    = BUILD_UE,
    parameter int unsigned SkippedW = SKIPPED_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Register file
    input  logic                       go_i,
    input  logic                       go_buffer_i,
    input  logic                       go_reuse_i,
    input  occ_config_t                live_cfg_i,
    input  logic                       abort_i,
    input  logic        [NUM_BUFS-1:0] discard_i,
    output logic                       go_full_o,
    output logic        [   OCC_W-1:0] occasion_o,
    output logic                       busy_o,
    output logic                       pending_o,
    output logic        [NUM_BUFS-1:0] owned_o,
    output logic        [SkippedW-1:0] skipped_inc_o,

    // Ingress
    output logic [NUM_BUFS-1:0]                      valid_clear_o,
    input  logic [NUM_BUFS-1:0]                      valid_i,
    input  logic [NUM_BUFS-1:0]                      filling_i,
    input  logic [NUM_BUFS-1:0]                      fill_start_i,
    input  logic [NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len_i,

    // Rate recovery
    output logic                job_valid_o,
    output job_t                job_o,
    input  logic                job_ready_i,
    input  logic [NUM_BUFS-1:0] rr_reading_i,
    input  logic                rr_idle_i,

    // Cores, results observed on their way to the DMA
    input logic         [NUM_CORES-1:0] chan_release_i,
    input logic         [NUM_CORES-1:0] result_valid_i,
    input logic         [NUM_CORES-1:0] result_ready_i,
    input core_result_t [NUM_CORES-1:0] result_i,

    // End records to the DMA
    output logic      end_valid_o,
    output end_info_t end_o,
    input  logic      end_ready_i
);

  // Slots cover every occasion from the oldest unqueued end record to the
  // pending GO. go_full_o keeps that span below EndSlots.
  localparam int unsigned EndSlots = 8;
  localparam int unsigned EndCountW = $clog2(EndSlots) + 1;
  localparam int unsigned OutstandW = 4;
  localparam int unsigned ReportW = 2;
  localparam int unsigned WriteCancel = 0;
  localparam int unsigned WriteRun = 1;
  localparam int unsigned WriteDrain = 2;
  localparam int unsigned NumWrite = 3;
  localparam int unsigned CountLeaves = 2 ** $clog2(NUM_CAND);
  localparam int unsigned SlotW = $clog2(EndSlots);
  localparam int unsigned IssuedW = $clog2(SCAN_JOBS + 1);
  localparam int unsigned SizeCountW = $clog2(NUM_SIZES + 1);

  // First position of the scan order: AL 16, CCE 0, size 0
  localparam scan_pos_t ScanFirst = '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};

  // ==========================================================================
  // Occasion state
  // ==========================================================================

  logic        [       OCC_W-1:0] occasion_q;

  logic                           pend_valid_q;
  occ_config_t                    pend_cfg_q;
  logic                           pend_buffer_q;
  logic                           pend_reuse_q;

  logic                           run_valid_q;
  logic        [       OCC_W-1:0] run_occ_q;
  logic                           run_buffer_q;
  logic                           run_reuse_q;

  logic                           drain_valid_q;
  logic        [       OCC_W-1:0] drain_occ_q;
  logic        [END_STATUS_W-1:0] drain_status_q;
  logic        [    NUM_CAND-1:0] drain_skipped_q;
  logic        [    NUM_CAND-1:0] drain_invalid_q;
  logic        [    SkippedW-1:0] drain_skipped_jobs_q;
  scan_pos_t                      drain_next_q;

  logic        [   OutstandW-1:0] outstanding_q;
  logic        [ END_COUNT_W-1:0] decodes_q;
  logic        [ END_COUNT_W-1:0] early_q;

  logic        [   EndCountW-1:0] open_q;
  logic        [   EndCountW-1:0] cancelled_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic                           start_ready;
  logic                           start_d;
  logic                           start_q;
  logic                           start;
  logic                           cancel;
  logic                           stop;
  logic                           abort_start_q;
  logic                           abort_run;
  logic                           halt;
  logic                           run_end;
  logic                           run_holds;
  logic                           run_to_drain;
  logic                           run_record;
  logic                           drain_record;
  logic        [       OCC_W-1:0] head_occ;

  logic                           enum_offer;
  logic                           enum_remaining;
  logic        [    NUM_CAND-1:0] enum_skipped;
  logic        [    SkippedW-1:0] enum_skipped_jobs;
  logic        [    NUM_CAND-1:0] enum_invalid;
  logic                           enum_short_fill;
  scan_pos_t                      enum_next;
  logic                           enum_limit;

  logic        [    NUM_CAND-1:0] cancel_skipped;
  logic        [    SkippedW-1:0] cancel_skipped_jobs;
  scan_pos_t                      cancel_next;

  // The start is decided a cycle ahead and takes effect from start_q, to
  // keep the stream input out of the job pipeline and the end-record queue.
  // A first beat for the buffer in the deciding cycle wins, and the start
  // then waits for the fill to end. The decision sets the owned flag, which
  // stalls any later first beat.
  assign start_ready = pend_valid_q && !go_i && !abort_i && !filling_i[pend_buffer_q] &&
                       (valid_i[pend_buffer_q] || pend_reuse_q);
  assign start_d = start_ready && !fill_start_i[pend_buffer_q];
  assign start = start_q;

  assign cancel = pend_valid_q && (go_i || abort_i);
  assign stop = run_valid_q && (start || abort_i);

  // An ABORT in the cycle a start takes effect belongs to the new occasion.
  // It stops that occasion in the next cycle, before any job is picked.
  assign abort_run = (abort_i && !start) || abort_start_q;
  assign halt = stop || (run_valid_q && abort_start_q);

  assign run_end = run_valid_q && (halt || !enum_remaining);
  assign run_holds = run_valid_q && !drain_valid_q && run_occ_q == head_occ;

  // Reports from the cores
  logic [ReportW-1:0] reports;
  logic [ReportW-1:0] early_reports;
  logic [OutstandW-1:0] outstanding_next;
  logic [END_COUNT_W-1:0] decodes_next;
  logic [END_COUNT_W-1:0] early_next;

  always_comb begin
    reports       = '0;
    early_reports = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (result_valid_i[core] && result_ready_i[core]) begin
        reports += ReportW'(1);
        early_reports += ReportW'(result_i[core].early);
      end
    end
  end

  assign outstanding_next = outstanding_q + OutstandW'(enum_offer) - OutstandW'(reports);
  assign decodes_next     = decodes_q + END_COUNT_W'(reports);
  assign early_next       = early_q + END_COUNT_W'(early_reports);

  assign run_to_drain     = run_end && run_holds && outstanding_next != '0;
  assign run_record       = run_end && !run_to_drain;
  assign drain_record     = drain_valid_q && outstanding_next == '0;

  // ==========================================================================
  // End records
  // ==========================================================================

  logic      [    NumWrite-1:0]               wr_valid;
  end_info_t [    NumWrite-1:0]               wr_info;
  logic      [    NumWrite-1:0][SkippedW-1:0] wr_skipped_jobs;
  logic      [END_STATUS_W-1:0]               run_status;
  logic                                       emit;
  logic                                       emit_cancelled;
  logic      [    SkippedW-1:0]               emit_skipped_jobs;

  function automatic logic [SkippedW-1:0] count_sizes(cand_desc_t [NUM_CAND-1:0] cands);
    logic [CountLeaves-1:0][SkippedW-1:0] sum;
    for (int unsigned c = 0; c < CountLeaves; c++) begin
      sum[c] = '0;
      if (c < NUM_CAND) begin
        for (int unsigned s = 0; s < NUM_SIZES; s++) begin
          sum[c] += SkippedW'(cands[c].size_mask[s]);
        end
      end
    end
    for (int unsigned width = CountLeaves / 2; width > 0; width >>= 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // The abandoned and aborted flags mark an occasion that still had jobs to
  // issue when it was stopped.
  always_comb begin
    run_status                 = '0;
    run_status[END_ABANDONED]  = stop && start && enum_remaining;
    run_status[END_ABORTED]    = halt && abort_run && enum_remaining;
    run_status[END_SHORT_FILL] = enum_short_fill;
    run_status[END_SCAN_LIMIT] = enum_limit;
    run_status[END_REUSED]     = run_reuse_q;
  end

  always_comb begin
    wr_valid                                   = '0;
    wr_info                                    = '0;
    wr_skipped_jobs                            = '0;

    // Cancelled GO
    wr_valid[WriteCancel]                      = cancel;
    wr_info[WriteCancel].occasion              = occasion_q;
    wr_info[WriteCancel].status[END_CANCELLED] = 1'b1;
    wr_info[WriteCancel].skipped               = cancel_skipped;
    wr_info[WriteCancel].scan_next             = cancel_next;
    wr_skipped_jobs[WriteCancel]               = cancel_skipped_jobs;

    // Running occasion that ends with no job outstanding
    wr_valid[WriteRun]                         = run_record;
    wr_info[WriteRun].occasion                 = run_occ_q;
    wr_info[WriteRun].status                   = run_status;
    wr_info[WriteRun].decodes                  = run_holds ? decodes_next : '0;
    wr_info[WriteRun].early                    = run_holds ? early_next : '0;
    wr_info[WriteRun].skipped                  = enum_skipped;
    wr_info[WriteRun].invalid                  = enum_invalid;
    wr_info[WriteRun].scan_next                = enum_next;
    wr_skipped_jobs[WriteRun]                  = enum_skipped_jobs;

    // Stopped occasion whose last job has reported
    wr_valid[WriteDrain]                       = drain_record;
    wr_info[WriteDrain].occasion               = drain_occ_q;
    wr_info[WriteDrain].status                 = drain_status_q;
    wr_info[WriteDrain].decodes                = decodes_next;
    wr_info[WriteDrain].early                  = early_next;
    wr_info[WriteDrain].skipped                = drain_skipped_q;
    wr_info[WriteDrain].invalid                = drain_invalid_q;
    wr_info[WriteDrain].scan_next              = drain_next_q;
    wr_skipped_jobs[WriteDrain]                = drain_skipped_jobs_q;
  end

  end_info_t endq_info;

  bng_sched_endq #(
      .Depth    (EndSlots),
      .NumWrite (NumWrite),
      .JobCountW(SkippedW)
  ) u_endq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .wr_valid_i         (wr_valid),
      .wr_info_i          (wr_info),
      .wr_skipped_jobs_i  (wr_skipped_jobs),
      .end_valid_o        (end_valid_o),
      .end_o              (endq_info),
      .end_ready_i        (end_ready_i),
      .head_occasion_o    (head_occ),
      .emit_o             (emit),
      .emit_cancelled_o   (emit_cancelled),
      .emit_skipped_jobs_o(emit_skipped_jobs)
  );

  // ==========================================================================
  // Job enumeration
  // ==========================================================================

  logic issue;

  assign issue = run_holds && !halt;

  if (Build == BUILD_UE) begin : gen_ue_enum
    bng_sched_enum #(
        .JobCountW(SkippedW)
    ) u_enum (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start),
        .start_cfg_i     (pend_cfg_q),
        .start_fill_len_i(fill_len_i[pend_buffer_q]),
        .run_occasion_i  (run_occ_q),
        .run_buffer_i    (run_buffer_q),
        .issue_i         (issue),
        .flush_i         (halt),
        .chan_release_i  (chan_release_i),
        .job_valid_o     (job_valid_o),
        .job_o           (job_o),
        .job_ready_i     (job_ready_i),
        .offer_o         (enum_offer),
        .remaining_o     (enum_remaining),
        .skipped_o       (enum_skipped),
        .skipped_jobs_o  (enum_skipped_jobs),
        .invalid_o       (enum_invalid),
        .short_fill_o    (enum_short_fill)
    );

    assign enum_next  = '0;
    assign enum_limit = 1'b0;

    // A cancelled GO skips every candidate with a payload size
    always_comb begin
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        cancel_skipped[c] = |pend_cfg_q.cands[c].size_mask;
      end
    end

    assign cancel_skipped_jobs = count_sizes(pend_cfg_q.cands);
    assign cancel_next         = '0;
    assign end_o               = endq_info;

  end else begin : gen_scan_enum
    scan_pos_t                pend_first_q;
    logic                     pend_empty_q;
    scan_pos_t                go_first;
    logic                     go_empty;
    logic      [SkippedW-1:0] pend_left;
    logic      [SkippedW-1:0] pend_left_q;
    logic      [SkippedW-1:0] scan_skipped;
    logic      [SkippedW-1:0] scan_invalid;
    logic                     scan_remaining;
    logic                     scan_limit;
    logic      [ IssuedW-1:0] issued_q;
    logic                     issued_all;

    // First position at or after SCAN_START, found at the GO write
    always_comb begin
      logic [2**AL_LOG2_W-1:0] room;
      logic [      NUM_AL-1:0] lower;
      logic [   AL_LOG2_W-1:0] al;
      logic [       CCE_W-1:0] starts;
      logic [         CCE_W:0] index;
      logic                    aligned;
      logic                    same_start;
      logic [   NUM_SIZES-1:0] sizes_from;
      logic [  SIZE_IDX_W-1:0] first_size;
      logic [  SIZE_IDX_W-1:0] from_size;

      al   = live_cfg_i.scan_start.al_log2;
      room = '0;
      for (int unsigned a = 0; a < NUM_AL; a++) begin
        room[a]  = live_cfg_i.scan_al_mask[a] && (live_cfg_i.n_cce >> a) != '0;
        lower[a] = room[a] && AL_LOG2_W'(a) < al;
      end
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        sizes_from[s] = live_cfg_i.scan_size_mask[s] &&
                        SIZE_IDX_W'(s) >= live_cfg_i.scan_start.size_idx;
      end
      first_size = lowest_size(live_cfg_i.scan_size_mask);
      from_size  = lowest_size(sizes_from);

      starts     = live_cfg_i.n_cce >> al;
      aligned    = (live_cfg_i.scan_start.cce & ((CCE_W'(1) << al) - CCE_W'(1))) == '0;
      same_start = aligned && sizes_from != '0;
      index      = (CCE_W + 1)'(live_cfg_i.scan_start.cce >> al) + (CCE_W + 1)'(!same_start);

      go_empty   = 1'b0;
      go_first   = ScanFirst;
      if (live_cfg_i.scan_size_mask == '0) begin
        go_empty = 1'b1;
      end else if (room[al] && index < (CCE_W + 1)'(starts)) begin
        go_first.al_log2  = al;
        go_first.cce      = CCE_W'(index << al);
        go_first.size_idx = same_start ? from_size : first_size;
      end else if (lower != '0) begin
        go_first.al_log2  = highest_al(lower);
        go_first.cce      = '0;
        go_first.size_idx = first_size;
      end else begin
        go_empty = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_first_q <= '0;
        pend_empty_q <= 1'b0;
      end else if (go_i) begin
        pend_first_q <= go_first;
        pend_empty_q <= go_empty;
      end
    end

    // Positions from the first one to the end of the order
    always_comb begin
      logic [SizeCountW-1:0] sizes;
      logic [SizeCountW-1:0] below;
      logic [  SkippedW-1:0] starts;
      logic [  SkippedW-1:0] total;

      sizes = '0;
      below = '0;
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        sizes += SizeCountW'(pend_cfg_q.scan_size_mask[s]);
        if (SIZE_IDX_W'(s) < pend_first_q.size_idx) begin
          below += SizeCountW'(pend_cfg_q.scan_size_mask[s]);
        end
      end

      total = '0;
      for (int unsigned a = 0; a < NUM_AL; a++) begin
        starts = SkippedW'(pend_cfg_q.n_cce >> a);
        if (pend_cfg_q.scan_al_mask[a] && AL_LOG2_W'(a) < pend_first_q.al_log2) begin
          total += starts * SkippedW'(sizes);
        end
      end
      starts = SkippedW'(pend_cfg_q.n_cce >> pend_first_q.al_log2) -
               SkippedW'(pend_first_q.cce >> pend_first_q.al_log2);
      total += starts * SkippedW'(sizes) - SkippedW'(below);

      pend_left = pend_empty_q ? '0 : total;
    end

    // The count takes the cycle after the GO. The start is decided in that
    // cycle at the earliest and takes effect in the next, and a cancel comes
    // from a later APB transfer, so both find the count.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_left_q <= '0;
      end else begin
        pend_left_q <= pend_left;
      end
    end

    bng_sched_scan #(
        .JobCountW(SkippedW)
    ) u_enum (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start),
        .start_cfg_i     (pend_cfg_q),
        .start_first_i   (pend_first_q),
        .start_empty_i   (pend_empty_q),
        .start_left_i    (pend_left_q),
        .start_fill_len_i(fill_len_i[pend_buffer_q]),
        .run_occasion_i  (run_occ_q),
        .run_buffer_i    (run_buffer_q),
        .issue_i         (issue),
        .flush_i         (halt),
        .chan_release_i  (chan_release_i),
        .job_valid_o     (job_valid_o),
        .job_o           (job_o),
        .job_ready_i     (job_ready_i),
        .offer_o         (enum_offer),
        .remaining_o     (scan_remaining),
        .skipped_o       (scan_skipped),
        .invalid_o       (scan_invalid),
        .next_o          (enum_next),
        .limit_o         (scan_limit),
        .short_fill_o    (enum_short_fill)
    );

    // Decodes issued by the running occasion
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q <= '0;
      end else if (start) begin
        issued_q <= '0;
      end else if (enum_offer) begin
        issued_q <= issued_q + IssuedW'(1);
      end
    end

    // The enumerator raises its limit a cycle after the 96th offer. The
    // occasion has nothing left to issue from the offer on, so it ends there
    // with SCAN_LIMIT, and a stop in that cycle cannot mark it abandoned.
    assign issued_all          = issued_q == IssuedW'(SCAN_JOBS);
    assign enum_remaining      = scan_remaining && !issued_all;
    assign enum_limit          = scan_limit || (scan_remaining && issued_all);

    // Scan end records carry counts where the ue build has masks
    assign enum_skipped        = NUM_CAND'(scan_skipped);
    assign enum_skipped_jobs   = scan_skipped;
    assign enum_invalid        = NUM_CAND'(scan_invalid);

    assign cancel_skipped      = NUM_CAND'(pend_left_q);
    assign cancel_skipped_jobs = pend_left_q;
    assign cancel_next         = pend_empty_q ? ScanFirst : pend_first_q;

    // The end queue keeps no position, so it is held here per end slot
    scan_pos_t [EndSlots-1:0] end_next_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        end_next_q <= '0;
      end else begin
        for (int unsigned port = 0; port < NumWrite; port++) begin
          if (wr_valid[port]) begin
            end_next_q[wr_info[port].occasion[SlotW-1:0]] <= wr_info[port].scan_next;
          end
        end
      end
    end

    always_comb begin
      end_o           = endq_info;
      end_o.scan_next = end_next_q[head_occ[SlotW-1:0]];
    end

    `BNG_ASSERT(CountBeforeCancel, go_i |=> !cancel)
    `BNG_ASSERT(IssuedInRange, issued_q <= IssuedW'(SCAN_JOBS))
    `BNG_ASSERT(LimitOnlyWhenFull, (run_end && enum_limit) |-> issued_all)
    `BNG_ASSERT(
        FullNeverAbandoned,
        (run_end && issued_all) |-> (!run_status[END_ABANDONED] && !run_status[END_ABORTED]))
    `BNG_ASSERT(ScanStartInRange, go_i |-> int'(live_cfg_i.scan_start.al_log2) < NUM_AL)
  end

  // ==========================================================================
  // Occasion registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occasion_q           <= '0;
      start_q              <= 1'b0;
      abort_start_q        <= 1'b0;
      pend_valid_q         <= 1'b0;
      pend_buffer_q        <= 1'b0;
      pend_reuse_q         <= 1'b0;
      run_valid_q          <= 1'b0;
      run_occ_q            <= '0;
      run_buffer_q         <= 1'b0;
      run_reuse_q          <= 1'b0;
      drain_valid_q        <= 1'b0;
      drain_occ_q          <= '0;
      drain_status_q       <= '0;
      drain_skipped_q      <= '0;
      drain_invalid_q      <= '0;
      drain_skipped_jobs_q <= '0;
      drain_next_q         <= '0;
      outstanding_q        <= '0;
      decodes_q            <= '0;
      early_q              <= '0;
      open_q               <= '0;
      cancelled_q          <= '0;
    end else begin
      // Pending set
      if (go_i) begin
        occasion_q    <= occasion_q + OCC_W'(1);
        pend_valid_q  <= 1'b1;
        pend_buffer_q <= go_buffer_i;
        pend_reuse_q  <= go_reuse_i;
      end else if (abort_i || start_d) begin
        pend_valid_q <= 1'b0;
      end

      // Start and a late ABORT
      start_q       <= start_d;
      abort_start_q <= start && abort_i;

      // Running set
      if (start) begin
        run_valid_q  <= 1'b1;
        run_occ_q    <= occasion_q;
        run_buffer_q <= pend_buffer_q;
        run_reuse_q  <= pend_reuse_q;
      end else if (run_end) begin
        run_valid_q <= 1'b0;
      end

      // Draining set
      if (run_to_drain) begin
        drain_valid_q        <= 1'b1;
        drain_occ_q          <= run_occ_q;
        drain_status_q       <= run_status;
        drain_skipped_q      <= enum_skipped;
        drain_invalid_q      <= enum_invalid;
        drain_skipped_jobs_q <= enum_skipped_jobs;
        drain_next_q         <= enum_next;
      end else if (drain_record) begin
        drain_valid_q <= 1'b0;
      end

      // Report counts of the occasion holding jobs
      outstanding_q <= outstanding_next;
      if (drain_record || (run_record && run_holds)) begin
        decodes_q <= '0;
        early_q   <= '0;
      end else begin
        decodes_q <= decodes_next;
        early_q   <= early_next;
      end

      // End records not yet queued
      open_q      <= open_q + EndCountW'(go_i) - EndCountW'(emit);
      cancelled_q <= cancelled_q + EndCountW'(cancel) - EndCountW'(emit_cancelled);
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      pend_cfg_q <= live_cfg_i;
    end
  end

  // ==========================================================================
  // Status and buffer ownership
  // ==========================================================================

  logic                 run_valid_next;
  logic                 run_buffer_next;
  logic                 pend_valid_next;
  logic                 pend_buffer_next;
  logic                 pend_reuse_next;
  logic [EndCountW-1:0] open_next;
  logic [EndCountW-1:0] cancelled_next;
  logic [ NUM_BUFS-1:0] owned_next;
  logic                 limit_end;
  logic [ NUM_BUFS-1:0] go_release;
  logic [ NUM_BUFS-1:0] held_next;
  logic [ NUM_BUFS-1:0] held_q;
  logic [ NUM_BUFS-1:0] owned_q;
  logic                 go_full_q;
  logic                 busy_q;
  logic [ SkippedW-1:0] skipped_inc_q;

  assign run_valid_next   = start || (run_valid_q && !run_end);
  assign run_buffer_next  = start ? pend_buffer_q : run_buffer_q;
  assign pend_valid_next  = go_i || (pend_valid_q && !abort_i && !start_d);
  assign pend_buffer_next = go_i ? go_buffer_i : pend_buffer_q;
  assign pend_reuse_next  = go_i ? go_reuse_i : pend_reuse_q;
  assign open_next        = open_q + EndCountW'(go_i) - EndCountW'(emit);
  assign cancelled_next   = cancelled_q + EndCountW'(cancel) - EndCountW'(emit_cancelled);
  assign limit_end        = run_end && enum_limit;

  // A scan occasion stopped by SCAN_LIMIT holds its buffer for the reuse GO
  // that continues it, so no fill can replace the soft bits in between. A GO
  // without reuse for the buffer releases it, also when it is accepted before
  // the occasion ends, because that GO waits for a fill the hold would stall.
  always_comb begin
    for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
      go_release[buffer] = pend_valid_next && !pend_reuse_next && pend_buffer_next == buffer[0];
      held_next[buffer]  = (held_q[buffer] || (limit_end && run_buffer_q == buffer[0])) &&
                           !(start && pend_buffer_q == buffer[0]) &&
                           !discard_i[buffer] && !go_release[buffer];
    end
  end

  // Ownership uses the next running set, so a buffer is owned from the cycle
  // after its start is decided, and the offered job until the cycle after
  // acceptance, when rate recovery reports its reads.
  always_comb begin
    for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
      owned_next[buffer] = (start_d && pend_buffer_q == buffer[0]) ||
                           (run_valid_next && run_buffer_next == buffer[0]) ||
                           (job_valid_o && job_o.buffer == buffer[0]) ||
                           rr_reading_i[buffer] || held_next[buffer];
    end
  end

  // Consume valid
  always_comb begin
    for (int unsigned buffer = 0; buffer < NUM_BUFS; buffer++) begin
      valid_clear_o[buffer] = (start_d && pend_buffer_q == buffer[0]) ||
                              (discard_i[buffer] && !owned_q[buffer] && !filling_i[buffer]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      owned_q       <= '0;
      go_full_q     <= 1'b0;
      busy_q        <= 1'b0;
      skipped_inc_q <= '0;
    end else begin
      held_q <= held_next;
      owned_q <= owned_next;
      go_full_q     <= (pend_valid_next && cancelled_next >= EndCountW'(END_QUEUE_DEPTH)) ||
                       open_next >= EndCountW'(EndSlots - 1);
      busy_q <= open_next > EndCountW'(pend_valid_next);
      skipped_inc_q <= emit_skipped_jobs;
    end
  end

  assign occasion_o    = occasion_q;
  assign pending_o     = pend_valid_q;
  assign owned_o       = owned_q;
  assign go_full_o     = go_full_q;
  assign busy_o        = busy_q;
  assign skipped_inc_o = skipped_inc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(GoKnown, go_i)
  `BNG_ASSERT_KNOWN(AbortKnown, abort_i)
  `BNG_ASSERT_KNOWN(StatusKnown, {go_full_o, busy_o, pending_o, owned_o, valid_clear_o})
  `BNG_ASSERT(GoNotWhenFull, go_i |-> !go_full_o)

  // GO_FULL is registered from the next state, so it always describes the
  // current one. APB keeps two GO writes at least two cycles apart, so the
  // second is judged against the first.
  `BNG_ASSERT(GoApart, go_i |=> !go_i)

`ifdef BNG_ASSERT_ON
  logic go_full_now;

  assign go_full_now = (pend_valid_q && cancelled_q >= EndCountW'(END_QUEUE_DEPTH)) ||
                       open_q >= EndCountW'(EndSlots - 1);

  `BNG_ASSERT(GoFullCurrent, go_full_o == go_full_now)
`endif

  `BNG_ASSERT(GoAbortApart, !(go_i && abort_i))

  // A decided start keeps its buffer owned and free of fills until it takes
  // effect, and nothing is pending in that cycle.
  `BNG_ASSERT(StartOwned, start |-> (owned_o[pend_buffer_q] && !filling_i[pend_buffer_q]))
  `BNG_ASSERT(StartNothingPending, start |-> !pend_valid_q)
  `BNG_ASSERT(AbortStartRunning, abort_start_q |-> (run_valid_q && !start && !pend_valid_q))

  `BNG_COVER(CoverFirstBeatWins, start_ready && fill_start_i[pend_buffer_q])
  `BNG_COVER(CoverGoAtStart, start && go_i)
  `BNG_COVER(CoverAbortAtStart, start && abort_i)

  `BNG_ASSERT(OpenInRange, open_q < EndCountW'(EndSlots))
  `BNG_ASSERT(OwnedNotFilling, (owned_o & filling_i) == '0)
  `BNG_ASSERT(DrainNeedsFreeSlot, run_to_drain |-> !drain_valid_q)
  `BNG_ASSERT(
      OutstandingNoUnderflow,
      (OutstandW + 1)'(outstanding_q) + (OutstandW + 1)'(enum_offer) >= (OutstandW + 1)'(reports))
  `BNG_ASSERT(OutstandingNoOverflow, outstanding_q < OutstandW'(2 ** OutstandW - 1))
  `BNG_ASSERT(OfferOnlyWhenHolding, enum_offer |-> run_holds)
  `BNG_ASSERT(JobsOnlyWhenIssuing, job_valid_o |-> job_o.occasion == head_occ)
  `BNG_ASSERT(RrIdleNotReading, rr_idle_i |-> rr_reading_i == '0)

  // Issue and read overlap: the buffer of an accepted job is read by rate
  // recovery from the next cycle, and stays owned throughout.
  `BNG_ASSERT(AcceptThenReading, (job_valid_o && job_ready_i) |=> rr_reading_i[$past(job_o.buffer)])
  `BNG_ASSERT(AcceptKeepsOwned, (job_valid_o && job_ready_i) |=> owned_o[$past(job_o.buffer)])
  `BNG_ASSERT(RunOwnsBuffer, run_valid_q |-> owned_o[run_buffer_q])

  // Buffer held after SCAN_LIMIT
  `BNG_ASSERT(HeldOwned, (held_q & ~owned_o) == '0)
  `BNG_ASSERT(HeldNotRunning, run_valid_q |-> !held_q[run_buffer_q])

`ifdef BNG_ASSERT_ON
  logic limit_hold;

  assign limit_hold = limit_end && !discard_i[run_buffer_q] && !go_release[run_buffer_q];

  `BNG_ASSERT(LimitKeepsBuffer, limit_hold |=> owned_o[$past(run_buffer_q)])
`endif

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_report_checks
    `BNG_ASSERT(ReportOfHead,
                (result_valid_i[core] && result_ready_i[core]) |->
                (result_i[core].job.occasion == head_occ && outstanding_q != '0))
    `BNG_ASSERT_STABLE(ResultStable, result_valid_i[core], result_ready_i[core], result_i[core])
  end

endmodule

// ============================================================================
// bng_cover_top.sv : occasion, stream, ring and reset cover points
// ============================================================================

module bng_cover_top
  import bng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,

    // Stream
    input logic                              beat_valid_i,
    input logic                              beat_ready_i,
    input logic                              beat_first_i,
    input logic [WORD_LLRS*STREAM_LLR_W-1:0] beat_data_i,
    input logic [             WORD_LLRS-1:0] beat_keep_i,
    input logic [              NUM_BUFS-1:0] filling_i,
    input logic                              overflow_i,
    input logic                              dropped_i,
    input logic                              abandoned_i,

    // Registers and commands
    input logic                  apb_access_i,
    input logic                  apb_write_i,
    input logic [APB_ADDR_W-1:0] apb_addr_i,
    input logic [           1:0] apb_go_i,
    input logic                  apb_ready_i,
    input logic                  apb_error_i,
    input logic                  go_full_i,
    input logic                  abort_i,
    input logic                  pending_i,
    input logic                  halt_i,
    input logic                  axi_idle_i,

    // Issued jobs
    input logic                 job_fire_i,
    input logic [    OCC_W-1:0] job_occasion_i,
    input logic [AL_LOG2_W-1:0] job_al_log2_i,
    input logic [    CCE_W-1:0] job_first_cce_i,

    // Channel buffer loads
    input logic        [NUM_CORES-1:0] load_start_i,
    input rm_mode_e                    load_mode_i,
    input logic        [  LOG_N_W-1:0] load_n_log2_i,
    input logic        [      K_W-1:0] load_k_i,
    input logic        [      E_W-1:0] load_e_i,
    input logic        [ NUM_CAND-1:0] load_merged_i,
    input rnti_table_t                 load_rntis_i,

    // Core results
    input logic    [NUM_CORES-1:0]          result_valid_i,
    input logic    [NUM_CORES-1:0]          result_ready_i,
    input logic    [NUM_CORES-1:0]          result_detected_i,
    input logic    [NUM_CORES-1:0]          result_early_i,
    input logic    [NUM_CORES-1:0][A_W-1:0] result_a_i,
    input logic    [NUM_CORES-1:0][    1:0] result_slot_i,
    input margin_t [NUM_CORES-1:0]          result_margin_i,
    input logic    [NUM_CORES-1:0]          core_busy_i,

    // End records
    input logic                end_fire_i,
    input logic [        15:0] end_status_i,
    input logic [         7:0] end_decodes_i,
    input logic [NUM_CAND-1:0] end_invalid_i,

    // Ring and AXI
    input logic       ring_full_i,
    input logic       watermark_i,
    input logic       awvalid_i,
    input logic       wvalid_i,
    input logic       bfire_i,
    input logic [1:0] bresp_i
);

  // ==========================================================================
  // Stream beats
  // ==========================================================================

  logic beat_saturated;

  // Every LLR of a full beat clips to the store's 6-bit range
  always_comb begin
    beat_saturated = (beat_keep_i == '1);
    for (int i = 0; i < WORD_LLRS; i++) begin
      if (int'($signed(
              beat_data_i[i*STREAM_LLR_W+:STREAM_LLR_W]
          )) > -STORE_LLR_MAX && int'($signed(
              beat_data_i[i*STREAM_LLR_W+:STREAM_LLR_W]
          )) < STORE_LLR_MAX) begin
        beat_saturated = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Loaded codes
  // ==========================================================================

  logic        loaded;
  int unsigned loaded_n;
  int unsigned loaded_k;
  int unsigned loaded_e;
  logic        rnti_duplicate;

  assign loaded   = |load_start_i;
  assign loaded_n = 1 << load_n_log2_i;
  assign loaded_k = int'(load_k_i);
  assign loaded_e = int'(load_e_i);

  always_comb begin
    rnti_duplicate = 1'b0;
    for (int i = 0; i < NUM_RNTI; i++) begin
      for (int j = i + 1; j < NUM_RNTI; j++) begin
        if (load_rntis_i.valid[i] && load_rntis_i.valid[j] &&
            load_rntis_i.value[i] == load_rntis_i.value[j]) begin
          rnti_duplicate = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Jobs of one occasion on shared CCEs
  // ==========================================================================

  // Every job issued in the current occasion is kept, and each new one is
  // compared with them all
  localparam int unsigned Kept = SCAN_JOBS;

  logic        [    OCC_W-1:0] kept_occasion_q;
  int unsigned                 kept_count_q;
  logic        [AL_LOG2_W-1:0] kept_al_q       [Kept];
  logic        [    CCE_W-1:0] kept_first_q    [Kept];
  logic                        shared_levels;

  always_comb begin
    shared_levels = 1'b0;
    if (job_fire_i && job_occasion_i == kept_occasion_q) begin
      for (int i = 0; i < Kept; i++) begin
        if (i < kept_count_q && kept_al_q[i] != job_al_log2_i &&
            int'(job_first_cce_i) < int'(kept_first_q[i]) + (1 << kept_al_q[i]) &&
            int'(kept_first_q[i]) < int'(job_first_cce_i) + (1 << job_al_log2_i)) begin
          shared_levels = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      kept_occasion_q <= '0;
      kept_count_q    <= 0;
    end else if (job_fire_i && job_occasion_i != kept_occasion_q) begin
      kept_occasion_q <= job_occasion_i;
      kept_count_q    <= 1;
    end else if (job_fire_i && kept_count_q < Kept) begin
      kept_count_q <= kept_count_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire_i) begin
      if (job_occasion_i != kept_occasion_q) begin
        kept_al_q[0]    <= job_al_log2_i;
        kept_first_q[0] <= job_first_cce_i;
      end else if (kept_count_q < Kept) begin
        kept_al_q[kept_count_q]    <= job_al_log2_i;
        kept_first_q[kept_count_q] <= job_first_cce_i;
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic [NUM_CORES-1:0] result_fire;
  logic [NUM_CORES-1:0] result_valid_q;

  assign result_fire = result_valid_i & result_ready_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= result_valid_i;
    end
  end

  logic smallest_detected;
  logic largest_detected;
  logic slot3_detected;
  logic early_result;
  logic detected_negative;

  always_comb begin
    smallest_detected = 1'b0;
    largest_detected  = 1'b0;
    slot3_detected    = 1'b0;
    early_result      = 1'b0;
    detected_negative = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (result_fire[c] && result_detected_i[c] && result_a_i[c] == A_W'(A_MIN)) begin
        smallest_detected = 1'b1;
      end
      if (result_fire[c] && result_detected_i[c] && result_a_i[c] == A_W'(A_MAX)) begin
        largest_detected = 1'b1;
      end
      if (result_fire[c] && result_detected_i[c] && result_slot_i[c] == 2'd3) begin
        slot3_detected = 1'b1;
      end
      if (result_fire[c] && result_early_i[c]) begin
        early_result = 1'b1;
      end
      if (result_fire[c] && result_detected_i[c] && result_margin_i[c] < 0) begin
        detected_negative = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Requirement corner cases
  // ==========================================================================

  RepeatAboveTwiceN :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    loaded && load_mode_i == MODE_REPEAT && loaded_e > 2 * loaded_n);

  // One more payload bit would shorten, or one fewer would puncture
  PunctureAtBoundary :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    loaded && load_mode_i == MODE_PUNCTURE && 16 * (loaded_k + 1) > 7 * loaded_e);

  ShortenAtBoundary :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    loaded && load_mode_i == MODE_SHORTEN && 16 * (loaded_k - 1) <= 7 * loaded_e);

  SmallestPayloadDetected :
  cover property (@(posedge clk_i) disable iff (!rst_n) smallest_detected);

  LargestPayloadDetected :
  cover property (@(posedge clk_i) disable iff (!rst_n) largest_detected);

  SharedCceTwoLevels :
  cover property (@(posedge clk_i) disable iff (!rst_n) shared_levels);

  NewOccasionMidSearch :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    end_fire_i && end_status_i[END_ABANDONED] && end_decodes_i != '0);

  SaturatedBeat :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    beat_valid_i && beat_ready_i && beat_saturated);

  // ==========================================================================
  // Blind search
  // ==========================================================================

  MergedCandidates :
  cover property (@(posedge clk_i) disable iff (!rst_n) loaded && $countones(load_merged_i) > 1);

  InvalidCandidate :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_invalid_i != '0);

  CancelledGo :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_status_i[END_CANCELLED]);

  AbortedOccasion :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_status_i[END_ABORTED]);

  AbortPendingGo :
  cover property (@(posedge clk_i) disable iff (!rst_n) abort_i && pending_i);

  ShortFill :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_status_i[END_SHORT_FILL]);

  ReuseGo :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_status_i[END_REUSED]);

  ScanLimit :
  cover property (@(posedge clk_i) disable iff (!rst_n) end_fire_i && end_status_i[END_SCAN_LIMIT]);

  // A GO with REUSE for a buffer that is not filling starts its occasion in
  // the cycle after its access phase, which here meets a job hand-off
  logic go_starts;

  assign go_starts = apb_access_i && apb_ready_i && !apb_error_i && apb_write_i && apb_addr_i == REG_GO &&
      apb_go_i[1] && !filling_i[apb_go_i[0]];

  GoStartAtHandoff :
  cover property (@(posedge clk_i) disable iff (!rst_n) $past(go_starts) && job_fire_i);

  GoRefused :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    apb_access_i && apb_write_i && apb_addr_i == REG_GO && go_full_i);

  NoValidRnti :
  cover property (@(posedge clk_i) disable iff (!rst_n) loaded && load_rntis_i.valid == '0);

  DuplicateRnti :
  cover property (@(posedge clk_i) disable iff (!rst_n) loaded && rnti_duplicate);

  DetectionInSlot3 :
  cover property (@(posedge clk_i) disable iff (!rst_n) slot3_detected);

  // ==========================================================================
  // Cores
  // ==========================================================================

  DetectionCore0 :
  cover property (@(posedge clk_i) disable iff (!rst_n) result_fire[0] && result_detected_i[0]);

  DetectionCore1 :
  cover property (@(posedge clk_i) disable iff (!rst_n) result_fire[1] && result_detected_i[1]);

  EarlyTermination :
  cover property (@(posedge clk_i) disable iff (!rst_n) early_result);

  // A flagged path below the chosen one
  DetectionNegativeMargin :
  cover property (@(posedge clk_i) disable iff (!rst_n) detected_negative);

  BothCoresOffer :
  cover property (@(posedge clk_i) disable iff (!rst_n) result_valid_i == '1);

  BothCoresFinishTogether :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_i == '1 && result_valid_q == '0);

  // Both records compete for the result FIFO, which bng_dma gives to core 0
  BothDetectCore0First :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_valid_i == '1 && result_detected_i == '1 && result_fire[0]);

  // ==========================================================================
  // Stream, ring and bus
  // ==========================================================================

  FillOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_n) overflow_i);

  BeatDropped :
  cover property (@(posedge clk_i) disable iff (!rst_n) dropped_i);

  FillCut :
  cover property (@(posedge clk_i) disable iff (!rst_n) abandoned_i);

  FirstBeatStalled :
  cover property (@(posedge clk_i) disable iff (!rst_n) beat_valid_i && beat_first_i && !beat_ready_i);

  RingFullCoreStalled :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    ring_full_i && (result_valid_i & ~result_ready_i) != '0);

  RingFullBothStalled :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    ring_full_i && (result_valid_i & ~result_ready_i) == '1);

  WatermarkReached :
  cover property (@(posedge clk_i) disable iff (!rst_n) watermark_i);

  SlaveError :
  cover property (@(posedge clk_i) disable iff (!rst_n) bfire_i && bresp_i == 2'b10);

  DecodeError :
  cover property (@(posedge clk_i) disable iff (!rst_n) bfire_i && bresp_i == 2'b11);

  ApbError :
  cover property (@(posedge clk_i) disable iff (!rst_n) apb_ready_i && apb_error_i);

  HaltedIdle :
  cover property (@(posedge clk_i) disable iff (!rst_n) halt_i && axi_idle_i);

  // ==========================================================================
  // Resets
  // ==========================================================================

  // The port reset is sampled without a disable clause, because the reset
  // itself is the event
  ResetMidFill :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(filling_i != '0));

  ResetMidBurst :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(awvalid_i || wvalid_i));

  ResetMidDecode :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(core_busy_i != '0));

  ResetBothCoresBusy :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(core_busy_i == '1));

endmodule

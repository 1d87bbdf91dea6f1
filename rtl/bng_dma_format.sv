// ============================================================================
// bng_dma_format.sv : detection and end record formatter
// ============================================================================

`include "bng_assert.svh"

module bng_dma_format
  import bng_pkg::*;
#(
    parameter build_e Build = BUILD_UE
) (
    // Clock and reset serve the assertions only
    input logic clk_i,
    input logic rst_ni,

    input  logic                      valid_i,
    input  core_result_t              result_i,
    input  logic         [CORE_W-1:0] core_i,
    input  end_info_t                 end_i,
    input  logic                      is_end_i,
    output record_t                   record_o
);

  localparam int unsigned PayloadWord = 8;
  localparam int unsigned PayloadWords = (A_MAX + 31) / 32;

  record_t detection;
  record_t occasion_end;

  // ==========================================================================
  // Detection record
  // ==========================================================================

  logic [A_MAX-1:0] payload_used;
  logic [PayloadWords*32-1:0] payload;

  // Bits at and above A are forced to 0 whatever the core left there
  always_comb begin
    for (int i = 0; i < A_MAX; i++) begin
      payload_used[i] = (A_W'(i) < result_i.job.a);
    end
  end

  assign payload = (PayloadWords * 32)'(result_i.payload & payload_used);

  always_comb begin
    detection = '0;

    detection[0][7:0] = (Build == BUILD_SCAN) ? REC_SCAN_DET : REC_UE_DET;
    detection[0][31:16] = result_i.job.occasion;

    if (Build == BUILD_SCAN) begin
      detection[1][6:0] = result_i.job.cand;
    end else begin
      detection[1][5:0] = result_i.job.cand[5:0];
    end
    detection[1][10:8] = result_i.job.al_log2;
    detection[1][23:16] = result_i.job.first_cce;
    detection[1][24] = core_i;
    detection[1][27:26] = result_i.job.size_idx;

    detection[2][7:0] = result_i.job.a;
    if (Build == BUILD_UE) begin
      detection[2][17:16] = result_i.rnti_slot;
    end

    detection[3][15:0]  = result_i.rnti;
    detection[3][31:16] = result_i.margin;

    if (Build == BUILD_UE) begin
      detection[4] = result_i.job.merged[31:0];
      detection[5][15:0] = result_i.job.merged[NUM_CAND-1:32];
    end

    for (int w = 0; w < PayloadWords; w++) begin
      detection[PayloadWord+w] = payload[32*w+:32];
    end
  end

  // ==========================================================================
  // End record
  // ==========================================================================

  always_comb begin
    occasion_end = '0;

    occasion_end[0][7:0] = REC_END;
    occasion_end[0][31:16] = end_i.occasion;

    occasion_end[1][7:0] = end_i.decodes;
    occasion_end[1][15:8] = end_i.early;
    occasion_end[1][21:16] = end_i.status[5:0];

    // The scan build carries counts, zero-extended, in the mask fields
    occasion_end[2] = end_i.skipped[31:0];
    occasion_end[4] = end_i.invalid[31:0];
    if (Build == BUILD_SCAN) begin
      occasion_end[3][$bits(scan_pos_t)-1:0] = end_i.scan_next;
    end else begin
      occasion_end[3][15:0] = end_i.skipped[NUM_CAND-1:32];
      occasion_end[5][15:0] = end_i.invalid[NUM_CAND-1:32];
    end
  end

  assign record_o = is_end_i ? occasion_end : detection;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{
          clk_i,
          rst_ni,
          valid_i,
          result_i.job.e,
          result_i.job.llr_start,
          result_i.job.buffer,
          result_i.job.core,
          result_i.job.rntis,
          result_i.job.threshold,
          result_i.detected,
          result_i.early,
          result_i.job.cand[CAND_W-1],
          result_i.job.merged,
          result_i.rnti_slot,
          end_i.status[15:6],
          end_i.skipped,
          end_i.invalid,
          end_i.scan_next
      };

  `BNG_ASSERT(PayloadSizeInRange, (valid_i && !is_end_i) |-> (result_i.job.a <= A_W'(A_MAX)))
  `BNG_ASSERT(PayloadSizeKnown, (valid_i && !is_end_i) |-> !$isunknown(result_i.job.a))

  if (Build == BUILD_SCAN) begin : gen_scan_checks
    `BNG_ASSERT(ScanCountsFit,
                (valid_i && is_end_i) |-> (end_i.skipped[NUM_CAND-1:16] == '0 &&
                                                         end_i.invalid[NUM_CAND-1:16] == '0))
  end

endmodule

// ============================================================================
// bng_rntirec.sv : scan RNTI recovery from the CRC residue
// ============================================================================

`include "bng_assert.svh"

module bng_rntirec
  import bng_pkg::*;
  import bng_crc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // From bng_crc
    input  logic         result_valid_i,
    input  core_result_t result_i,
    input  crc_residue_t residue_i,
    output logic         result_ready_o,

    // To the result FIFO
    output logic         result_valid_o,
    output core_result_t result_o,
    input  logic         result_ready_i
);

  logic    [RNTI_W-1:0] rnti;
  margin_t              threshold;
  logic                 passed;

  // ==========================================================================
  // Residue and margin filter
  // ==========================================================================

  // RNTI bit 15 - t is CRC bit 8 + t against syndrome bit 15 - t
  always_comb begin
    for (int t = 0; t < RESIDUE_BITS; t++) begin
      rnti[RNTI_W-1-t] = residue_i.crc[t] ^ residue_i.syndrome[RESIDUE_BITS-1-t];
    end
  end

  assign threshold = margin_t'({1'b0, result_i.job.threshold});
  assign passed    = result_i.detected && ($signed(result_i.margin) >= threshold);

  always_comb begin
    result_o           = result_i;
    result_o.detected  = passed;
    result_o.rnti_slot = '0;
    result_o.rnti      = '0;
    if (passed) begin
      result_o.rnti = rnti;
    end else begin
      result_o.margin  = '0;
      result_o.payload = '0;
    end
  end

  assign result_valid_o = result_valid_i;
  assign result_ready_o = result_ready_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(ResultValidKnown, result_valid_i)
  `BNG_ASSERT_STABLE(ResultHeld, result_valid_o, result_ready_i, result_o)
  `BNG_ASSERT(EarlyNeverPasses, result_valid_i && result_i.early |-> !passed)
  `BNG_ASSERT(SlotZeroFromCrc, result_valid_i |-> result_i.rnti_slot == '0 && result_i.rnti == '0)

endmodule

// ============================================================================
// bng_ratrec_combine.sv : circular-buffer combining buffer
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_combine
  import bng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // One realigned word per cycle
    input logic                          comb_valid_i,
    input logic        [CBUF_ADDR_W-1:0] comb_index_i,
    input logic                          comb_add_i,
    input logic        [  WORD_LLRS-1:0] comb_mask_i,
    input store_word_t                   comb_data_i,

    output cbuf_word_t [CBUF_WORDS-1:0] words_o
);

  // ==========================================================================
  // Saturating addition
  // ==========================================================================

  localparam logic signed [LLR_W-1:0] LlrHigh = LLR_W'(LLR_MAX);
  localparam logic signed [LLR_W-1:0] LlrLow = -LlrHigh;

  cbuf_word_t combine_q[CBUF_WORDS];
  cbuf_word_t old_word;
  cbuf_word_t new_word;

  assign old_word = combine_q[comb_index_i];

  for (genvar j = 0; j < WORD_LLRS; j++) begin : gen_lane
    logic signed [LLR_W-1:0] stored;
    logic signed [LLR_W-1:0] incoming;
    logic signed [  LLR_W:0] sum;

    assign stored   = old_word[j];
    assign incoming = LLR_W'(signed'(comb_data_i[j]));
    assign sum      = {stored[LLR_W-1], stored} + {incoming[LLR_W-1], incoming};

    // Masked lanes keep their value when adding. Otherwise they hold
    // punctured or shortened positions, which the write-out replaces.
    always_comb begin
      if (!comb_add_i) begin
        new_word[j] = incoming;
      end else if (!comb_mask_i[j]) begin
        new_word[j] = stored;
      end else if (sum > (LLR_W + 1)'(signed'(LlrHigh))) begin
        new_word[j] = LlrHigh;
      end else if (sum < (LLR_W + 1)'(signed'(LlrLow))) begin
        new_word[j] = LlrLow;
      end else begin
        new_word[j] = sum[LLR_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Buffer
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (comb_valid_i) begin
      combine_q[comb_index_i] <= new_word;
    end
  end

  for (genvar w = 0; w < CBUF_WORDS; w++) begin : gen_word
    assign words_o[w] = combine_q[w];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(CombValidKnown, comb_valid_i)
  `BNG_ASSERT(CombKnown, comb_valid_i |-> !$isunknown({comb_index_i, comb_add_i, comb_mask_i,
                                                       comb_data_i}))

endmodule

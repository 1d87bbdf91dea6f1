// ============================================================================
// bng_chanbuf_llr.sv : channel LLRs of both channel buffers
// ============================================================================

`include "bng_assert.svh"

module bng_chanbuf_llr
  import bng_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         load_buf_i,
    input  logic                         chan_we_i,
    input  logic       [CHAN_ADDR_W-1:0] chan_addr_i,
    input  chan_word_t                   chan_data_i,
    input  logic                         dec_buf_i,
    output llr_t       [      N_MAX-1:0] dec_llr_o
);

  chan_word_t [CHAN_WORDS-1:0] llr_q[NUM_BUFS];

  // ==========================================================================
  // Write port
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (chan_we_i) begin
      llr_q[load_buf_i][chan_addr_i] <= chan_data_i;
    end
  end

  // ==========================================================================
  // Decode view
  // ==========================================================================

  assign dec_llr_o = llr_q[dec_buf_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(WriteKnown, chan_we_i)
  `BNG_ASSERT_KNOWN(DecBufferKnown, dec_buf_i)
  `BNG_ASSERT(WriteAddressKnown, chan_we_i |-> !$isunknown({load_buf_i, chan_addr_i}))

endmodule

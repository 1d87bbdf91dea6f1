// ============================================================================
// bng_fv_ratrec_combine.sv : recovered LLR equals the saturating sum
// ============================================================================

`include "bng_fv.svh"

// One lane of one word, chosen freely, is followed. A plain write sets its
// value, and each repetition adds to it with saturation to [-127, +127], in
// the order the repetitions arrive.
module bng_fv_ratrec_combine
  import bng_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          comb_valid_i,
    input logic        [CBUF_ADDR_W-1:0] comb_index_i,
    input logic                          comb_add_i,
    input logic        [  WORD_LLRS-1:0] comb_mask_i,
    input store_word_t                   comb_data_i,
    input cbuf_word_t  [ CBUF_WORDS-1:0] words_o
);

  localparam int unsigned LaneW = $clog2(WORD_LLRS);

  `BNG_FV_START_IN_RESET
  `BNG_FV_CONST(word, CBUF_ADDR_W, CBUF_WORDS - 1)
  `BNG_FV_CONST(lane, LaneW, WORD_LLRS - 1)

  // ==========================================================================
  // Reference sum
  // ==========================================================================

  logic       known_q;
  int         sum_q;
  int         incoming;
  int         added;
  logic       hit;
  logic [7:0] stored;

  assign hit      = comb_valid_i && comb_index_i == word;
  assign incoming = int'(signed'(comb_data_i[lane]));
  assign added    = sum_q + incoming;
  assign stored   = words_o[word][lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      sum_q   <= 0;
    end else if (hit && !comb_add_i) begin
      known_q <= 1'b1;
      sum_q   <= incoming;
    end else if (hit && comb_mask_i[lane]) begin
      if (added > LLR_MAX) begin
        sum_q <= LLR_MAX;
      end else if (added < -LLR_MAX) begin
        sum_q <= -LLR_MAX;
      end else begin
        sum_q <= added;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

`ifdef BNG_FORMAL
  StoreLlrInRange :
  assume property (@(posedge clk_i) !rst_ni || !comb_valid_i ||
                   (incoming >= -STORE_LLR_MAX && incoming <= STORE_LLR_MAX));
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  SaturatingSum :
  assert property (@(posedge clk_i) !rst_ni || !known_q || int'(signed'(stored)) == sum_q);
  NeverMinus128 :
  assert property (@(posedge clk_i) !rst_ni || !known_q || stored != 8'h80);
`else
  SaturatingSum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) known_q |-> int'(signed'(stored)) == sum_q)
  else $error("%m: SaturatingSum failed");
  NeverMinus128 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) known_q |-> stored != 8'h80)
  else $error("%m: NeverMinus128 failed");
`endif

endmodule

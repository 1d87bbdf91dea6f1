// ============================================================================
// bng_cover_combine.sv : repetition sum cover points
// ============================================================================

module bng_cover_combine
  import bng_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        comb_valid_i,
    input logic                        comb_add_i,
    input logic        [WORD_LLRS-1:0] comb_mask_i,
    input store_word_t                 comb_data_i,
    input cbuf_word_t                  stored_i
);

  // E is at most four times N, so four saturated store LLRs make the
  // largest sum (124), and the saturation to 127 is never reached
  localparam int SumLargest = 4 * STORE_LLR_MAX;

  logic high;
  logic low;
  int   sum;

  always_comb begin
    high = 1'b0;
    low  = 1'b0;
    sum  = 0;
    for (int j = 0; j < WORD_LLRS; j++) begin
      sum = int'($signed(stored_i[j])) + int'($signed(comb_data_i[j]));
      if (comb_mask_i[j] && sum >= SumLargest) high = 1'b1;
      if (comb_mask_i[j] && sum <= -SumLargest) low = 1'b1;
    end
  end

  RepetitionSumLargest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comb_valid_i && comb_add_i && high);

  RepetitionSumSmallest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comb_valid_i && comb_add_i && low);

endmodule

// ============================================================================
// bng_ratrec_deint.sv : write-out order and sub-block deinterleaving
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_deint
  import bng_pkg::*;
  import bng_tables_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job start, with the circular-buffer words the job reads
    input logic                   start_i,
    input logic [CBUF_ADDR_W-1:0] first_word_i,
    input logic [  CBUF_ADDR_W:0] end_word_i,

    // Job parameters, held from the cycle after start_i
    input logic [LOG_N_W-1:0] n_log2_i,
    input logic [  POS_W-1:0] zero_below_i,
    input logic [    POS_W:0] max_from_i,

    // Last combining write of a circular-buffer word
    input logic                   final_i,
    input logic [CBUF_ADDR_W-1:0] final_index_i,

    // Word order
    input  logic enable_i,
    input  logic last_enable_i,
    output logic pick_o,
    output logic pick_last_o,

    // Picked word, read in the cycle after the pick
    input  cbuf_word_t [ CBUF_WORDS-1:0] words_i,
    output logic                         valid_o,
    output logic                         last_o,
    output logic       [CHAN_ADDR_W-1:0] addr_o,
    output chan_word_t                   data_o
);

  // ==========================================================================
  // Source tables
  // ==========================================================================

  localparam int unsigned MinCode = 64;
  localparam int unsigned Sizes = LOG_N_MAX - 6 + 1;  // N = 64 to 512
  localparam int unsigned SizeW = $clog2(Sizes);
  localparam int unsigned FlatLlrs = CBUF_WORDS * WORD_LLRS;

  typedef logic [Sizes-1:0][CHAN_WORDS-1:0][CHAN_LLRS-1:0][POS_W-1:0] source_table_t;
  typedef logic [Sizes-1:0][CHAN_WORDS-1:0][CBUF_WORDS-1:0] need_table_t;
  typedef logic [Sizes-1:0][CHAN_WORDS-1:0] size_mask_t;

  // Channel position p takes y(Jinv(p)), Jinv(p) = Pinv(p / B) B + p mod B
  // with B = N / 32. The table holds Jinv for every lane of every word.
  function automatic source_table_t source_table();
    source_table_t table_out;
    int unsigned   block;
    int unsigned   position;
    for (int s = 0; s < Sizes; s++) begin
      block = (MinCode << s) / SUBBLOCK_SIZE;
      for (int a = 0; a < CHAN_WORDS; a++) begin
        for (int j = 0; j < CHAN_LLRS; j++) begin
          position = a * CHAN_LLRS + j;
          if (position < (MinCode << s)) begin
            table_out[s][a][j] = POS_W'(int'(SUBBLOCK_INVERSE[position/block]) * block +
                                        position % block);
          end else begin
            table_out[s][a][j] = '0;
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam source_table_t Sources = source_table();

  // Circular-buffer words that each channel word reads
  function automatic need_table_t need_table();
    need_table_t table_out;
    table_out = '0;
    for (int s = 0; s < Sizes; s++) begin
      for (int a = 0; a < (MinCode << s) / CHAN_LLRS; a++) begin
        for (int j = 0; j < CHAN_LLRS; j++) begin
          table_out[s][a][int'(Sources[s][a][j])/WORD_LLRS] = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  localparam need_table_t Needs = need_table();

  function automatic size_mask_t range_table();
    size_mask_t table_out;
    table_out = '0;
    for (int s = 0; s < Sizes; s++) begin
      for (int a = 0; a < (MinCode << s) / CHAN_LLRS; a++) begin
        table_out[s][a] = 1'b1;
      end
    end
    return table_out;
  endfunction

  localparam size_mask_t InRange = range_table();

  logic [SizeW-1:0] size_index;

  assign size_index = SizeW'(n_log2_i - LOG_N_W'(6));

  // ==========================================================================
  // Final words
  // ==========================================================================

  // Words the job never reads are punctured or shortened throughout, so they
  // count as final from the start
  logic [CBUF_WORDS-1:0] final_q;
  logic [CBUF_WORDS-1:0] untouched;

  always_comb begin
    for (int w = 0; w < CBUF_WORDS; w++) begin
      untouched[w] = (CBUF_ADDR_W'(w) < first_word_i) || ((CBUF_ADDR_W + 1)'(w) >= end_word_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else if (start_i) begin
      final_q <= untouched;
    end else if (final_i) begin
      final_q[final_index_i] <= 1'b1;
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================

  size_mask_t                   ready_by_size;
  logic       [ CHAN_WORDS-1:0] picked_q;
  logic       [ CHAN_WORDS-1:0] outstanding;
  logic       [ CHAN_WORDS-1:0] open;
  logic       [ CHAN_WORDS-1:0] chosen;
  logic       [CHAN_ADDR_W-1:0] pick_index;

  for (genvar s = 0; s < Sizes; s++) begin : gen_ready_size
    for (genvar a = 0; a < CHAN_WORDS; a++) begin : gen_ready_word
      assign ready_by_size[s][a] = ((final_q & Needs[s][a]) == Needs[s][a]);
    end
  end

  assign outstanding = InRange[size_index] & ~picked_q;
  assign open        = outstanding & ready_by_size[size_index];

  always_comb begin
    pick_index = '0;
    for (int a = CHAN_WORDS - 1; a >= 0; a--) begin
      if (open[a]) begin
        pick_index = CHAN_ADDR_W'(a);
      end
    end
  end

  // The last word waits for last_enable_i, which holds back load_done until
  // the frozen set is complete
  assign chosen      = CHAN_WORDS'(1'b1) << pick_index;
  assign pick_last_o = ((outstanding & ~chosen) == '0);
  assign pick_o      = enable_i && (open != '0) && (!pick_last_o || last_enable_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= '0;
    end else if (start_i) begin
      picked_q <= '0;
    end else if (pick_o) begin
      picked_q <= picked_q | chosen;
    end
  end

  logic                   valid_q;
  logic                   last_q;
  logic [CHAN_ADDR_W-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
      addr_q  <= '0;
    end else begin
      valid_q <= pick_o;
      if (pick_o) begin
        last_q <= pick_last_o;
        addr_q <= pick_index;
      end
    end
  end

  assign valid_o = valid_q;
  assign last_o  = last_q;
  assign addr_o  = addr_q;

  // ==========================================================================
  // Deinterleaving read
  // ==========================================================================

  logic [FlatLlrs-1:0][LLR_W-1:0] flat;

  assign flat = words_i;

  for (genvar j = 0; j < CHAN_LLRS; j++) begin : gen_lane
    logic [Sizes-1:0][POS_W-1:0] index_by_size;
    llr_t [Sizes-1:0]            source_by_size;
    logic [POS_W-1:0]            index;
    llr_t                        source;

    // Each size has its own small set of source positions per lane
    for (genvar s = 0; s < Sizes; s++) begin : gen_size
      localparam int unsigned Words = (MinCode << s) / CHAN_LLRS;
      localparam int unsigned WordW = $clog2(Words);

      logic [Words-1:0][POS_W-1:0] indices;
      llr_t [Words-1:0]            options;

      for (genvar a = 0; a < Words; a++) begin : gen_word
        assign indices[a] = Sources[s][a][j];
        assign options[a] = flat[Sources[s][a][j]];
      end

      assign index_by_size[s]  = indices[addr_q[WordW-1:0]];
      assign source_by_size[s] = options[addr_q[WordW-1:0]];
    end

    assign index  = index_by_size[size_index];
    assign source = source_by_size[size_index];

    // Punctured positions read 0 and shortened positions +127
    always_comb begin
      if (index < zero_below_i) begin
        data_o[j] = '0;
      end else if ((POS_W + 1)'(index) >= max_from_i) begin
        data_o[j] = llr_t'(LLR_MAX);
      end else begin
        data_o[j] = source;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(StartKnown, start_i)
  `BNG_ASSERT_KNOWN(FinalKnown, final_i)
  `BNG_ASSERT_KNOWN(PickKnown, pick_o)
  `BNG_ASSERT(StartWhenIdle, start_i |-> !enable_i && !final_i && (!valid_q || last_q))
  `BNG_ASSERT(FinalOnce, final_i |-> !final_q[final_index_i])
  `BNG_ASSERT(
      SizeSupported,
      (enable_i || valid_q) |-> (n_log2_i >= LOG_N_W'(6)) && (n_log2_i <= LOG_N_W'(LOG_N_MAX)))
  // The read sees every source final, so nothing was rewritten since the pick
  `BNG_ASSERT(ReadFinalWord,
              valid_q |-> ((final_q & Needs[size_index][addr_q]) == Needs[size_index][addr_q]))
  `BNG_ASSERT(ReadBelowN, valid_q |-> InRange[size_index][addr_q])
  `BNG_COVER(CoverSeveralOpen, enable_i && !$onehot0(open))

endmodule

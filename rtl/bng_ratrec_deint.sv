// ============================================================================
// bng_ratrec_deint.sv : sub-block deinterleaver read of one channel word
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_deint
  import bng_pkg::*;
  import bng_tables_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         read_i,
    input  logic       [    LOG_N_W-1:0] n_log2_i,
    input  logic       [CHAN_ADDR_W-1:0] addr_i,
    input  logic       [      POS_W-1:0] zero_below_i,
    input  logic       [        POS_W:0] max_from_i,
    input  chan_word_t [ CHAN_WORDS-1:0] words_i,
    output chan_word_t                   data_o
);

  // ==========================================================================
  // Inverse sub-block pattern
  // ==========================================================================

  typedef logic [SUBBLOCK_SIZE-1:0][SUBBLOCK_BITS-1:0] block_map_t;

  function automatic block_map_t invert_pattern();
    block_map_t inverse;
    inverse = '0;
    for (int i = 0; i < SUBBLOCK_SIZE; i++) begin
      inverse[SUBBLOCK_PERM[i]] = SUBBLOCK_BITS'(i);
    end
    return inverse;
  endfunction

  localparam block_map_t SubblockInverse = invert_pattern();

  // ==========================================================================
  // Lane sources
  // ==========================================================================

  // Channel position p takes y(Jinv(p)), Jinv(p) = Pinv(p / B) B + p mod B
  // with B = N / 32. From N = 256 up a word comes from one y word, below it
  // from 8 / B sub-blocks, so each lane has its own small source set.
  localparam int unsigned FlatLlrs = CHAN_WORDS * WORD_LLRS;

  logic [     FlatLlrs-1:0][LLR_W-1:0] flat;
  logic [SUBBLOCK_BITS-1:0]            block_wide;
  logic [  CHAN_ADDR_W-1:0]            word_wide;

  assign flat = words_i;
  assign block_wide = (n_log2_i == LOG_N_W'(LOG_N_MAX)) ? addr_i[CHAN_ADDR_W-1:1]
                                                         : addr_i[SUBBLOCK_BITS-1:0];
  assign word_wide  = (n_log2_i == LOG_N_W'(LOG_N_MAX))
                    ? {SubblockInverse[block_wide], addr_i[0]}
                    : {1'b0, SubblockInverse[block_wide]};

  for (genvar j = 0; j < WORD_LLRS; j++) begin : gen_lane
    localparam logic [2:0] Lane = 3'(j);

    logic [SUBBLOCK_BITS-1:0] block128;
    logic [SUBBLOCK_BITS-1:0] block64;
    llr_t                     from_wide;
    llr_t                     from128;
    llr_t                     from64;

    assign block128 = {addr_i[3:0], Lane[2]};
    assign block64  = {addr_i[2:0], Lane[2:1]};

    assign from_wide = flat[{word_wide, Lane}];
    assign from128   = flat[{2'b00, SubblockInverse[block128], Lane[1:0]}];
    assign from64    = flat[{3'b000, SubblockInverse[block64], Lane[0]}];

    // Circular-buffer index of the lane, for the puncturing and shortening
    // replacement
    logic [POS_W-1:0] index;
    llr_t             source;

    always_comb begin
      case (n_log2_i)
        LOG_N_W'(7): begin
          index  = {2'b00, SubblockInverse[block128], Lane[1:0]};
          source = from128;
        end
        LOG_N_W'(6): begin
          index  = {3'b000, SubblockInverse[block64], Lane[0]};
          source = from64;
        end
        default: begin
          index  = {word_wide, Lane};
          source = from_wide;
        end
      endcase
    end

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

  // N = 32 has no source set here: it needs K below 21
  `BNG_ASSERT(SizeSupported,
              read_i |-> (n_log2_i >= LOG_N_W'(6)) && (n_log2_i <= LOG_N_W'(LOG_N_MAX)))
  `BNG_ASSERT(AddrBelowN,
              read_i |-> (addr_i <= ({CHAN_ADDR_W{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - n_log2_i))))

endmodule

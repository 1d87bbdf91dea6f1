// ============================================================================
// bng_psum_slot.sv : partial sums of one path slot
// ============================================================================

`include "bng_assert.svh"

module bng_psum_slot
  import bng_pkg::*;
#(
    parameter  int unsigned Slot     = 0,
    localparam int unsigned ElemLog  = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW   = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned TopStage = LOG_N_MAX - 1,
    localparam int unsigned SumBits  = (2 ** (TopStage + 1)) - 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  sel_valid_i,
    input  logic [       SLOT_W-1:0]              parent_i,
    input  logic [            L-2:0][SumBits-1:0] peer_sum_i,
    input  logic                                  we_i,
    input  logic [      LOG_N_W-1:0]              leaf_log_i,
    input  logic [      LOG_N_W-1:0]              level_i,
    input  logic [LEAF_INFO_MAX-1:0]              x_i,
    input  logic [      LOG_N_W-1:0]              rd_stage_i,
    input  logic [       ChunkW-1:0]              rd_chunk_i,
    output logic [      SumBits-1:0]              sum_o,
    output logic [   LANE_ELEMS-1:0]              rd_o
);

  // Stage j holds the 2^j bits of the last finished left child of that size
  function automatic int unsigned stage_base(int unsigned stage);
    return (2 ** stage) - 1;
  endfunction

  function automatic int unsigned stage_chunks(int unsigned stage);
    return (stage > ElemLog) ? 2 ** (stage - ElemLog) : 1;
  endfunction

  logic [SumBits-1:0] sum_q;
  logic [SumBits-1:0] sum_d;

  assign sum_o = sum_q;

  // ==========================================================================
  // Update
  // ==========================================================================

  // A finished leaf of size 2^leaf_log is combined up through every right
  // child above it and stored at its first left-child ancestor. Bit i of
  // stage s is leaf bit i mod 2^leaf_log xor stored bit i mod 2^(j-1) of
  // stage j-1, for every leaf_log < j <= s with bit j-1 of i clear. The xor
  // is taken flat, not level by level, to keep it short behind the broadcast
  // permutation.
  logic [TopStage:1] above_leaf;

  always_comb begin
    for (int unsigned j = 1; j <= TopStage; j++) begin
      above_leaf[j] = (int'(leaf_log_i) < int'(j));
    end
  end

  // Every slot in index order, this one from its own register
  logic [L-1:0][SumBits-1:0] stored;

  for (genvar j = 0; j < L; j++) begin : gen_stored
    if (j == Slot) begin : gen_own
      assign stored[j] = sum_q;
    end else if (j < Slot) begin : gen_below
      assign stored[j] = peer_sum_i[j];
    end else begin : gen_above
      assign stored[j] = peer_sum_i[j-1];
    end
  end

  logic [SLOT_W-1:0] source;
  logic [SumBits-1:0] inherited;
  logic [LEAF_INFO_MAX-1:0] leaf_bits;

  // The broadcast selects the slot index rather than the 511 bits, so
  // sel_valid_i drives three muxes instead of the whole store.
  assign source    = sel_valid_i ? parent_i : SLOT_W'(Slot);
  assign inherited = stored[source];

  // Leaf bit i mod 2^leaf_log, repeated past the 32 bits of x_i
  always_comb begin
    for (int unsigned i = 0; i < LEAF_INFO_MAX; i++) begin
      leaf_bits[i] = x_i[0];
      for (int unsigned l = 1; l <= $clog2(LEAF_INFO_MAX); l++) begin
        if (int'(leaf_log_i) >= int'(l)) begin
          leaf_bits[i] = x_i[i%(2**l)];
        end
      end
    end
  end

  for (genvar s = 0; s <= TopStage; s++) begin : gen_stage
    logic [2**s-1:0] beta;
    logic [s:0][2**s-1:0] parts;

    // Part 0 is the leaf, repeated. Part j holds stage j-1 in the low
    // half of every 2^j-bit block and zeros in the high half.
    if (2 ** s <= LEAF_INFO_MAX) begin : gen_leaf_short
      assign parts[0] = leaf_bits[2**s-1:0];
    end else begin : gen_leaf_long
      assign parts[0] = {(2 ** s / LEAF_INFO_MAX) {leaf_bits}};
    end

    for (genvar j = 1; j <= s; j++) begin : gen_term
      localparam int unsigned Half = 2 ** (j - 1);
      localparam int unsigned Base = stage_base(j - 1);

      assign parts[j] = above_leaf[j] ? {(2 ** (s - j)) {{Half{1'b0}}, inherited[Base+:Half]}} : '0;
    end

    always_comb begin
      beta = '0;
      for (int unsigned j = 0; j <= s; j++) begin
        beta ^= parts[j];
      end
    end

    assign sum_d[stage_base(
        s
    )+:2**s] = (we_i && (level_i == s)) ? beta : inherited[stage_base(
        s
    )+:2**s];
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // Stages up to one chunk wide fill the low bits, wider stages are read a
  // chunk at a time
  logic [2**LOG_N_W-1:0][LANE_ELEMS-1:0] stage_word;

  // Codes past the top stage read zero, so the select never leaves the array
  for (genvar j = 0; j < 2 ** LOG_N_W; j++) begin : gen_stage_word
    if (j > TopStage) begin : gen_none
      assign stage_word[j] = '0;
    end else if (2 ** j <= LANE_ELEMS) begin : gen_narrow
      assign stage_word[j] = (rd_chunk_i == '0) ? LANE_ELEMS'(sum_q[stage_base(j)+:2**j]) : '0;
    end else begin : gen_wide
      localparam int unsigned Chunks = stage_chunks(j);
      logic [2**j-1:0] bits;

      assign bits = sum_q[stage_base(j)+:2**j];
      assign stage_word[j] = (int'(rd_chunk_i) < Chunks) ?
          bits[LANE_ELEMS*rd_chunk_i[j-ElemLog-1:0]+:LANE_ELEMS] : '0;
    end
  end

  assign rd_o = stage_word[rd_stage_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Leaves wider than x_i repeat it, which is exact only for constant leaves
  `BNG_ASSERT(WideLeafConstant, (we_i && (int'(leaf_log_i) > $clog2(LEAF_INFO_MAX)
                                )) |-> ((x_i == '0) || (x_i == '1)))

endmodule

// ============================================================================
// bng_crc_table.sv : interleaver table walk in decoding order
// ============================================================================

`include "bng_assert.svh"

module bng_crc_table
  import bng_pkg::*;
  import bng_crc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decode set-up
    input logic              start_i,
    input logic [INFO_W-1:0] offset_i, // 164 - K, valid with start_i

    // Visit
    input  logic                                        visit_i,
    input  logic      [LEAF_INFO_W-1:0]                 count_i,
    output logic      [  CRC_LANES-1:0]                 take_o,
    output logic      [ LANE_CNT_W-1:0]                 taken_o,
    output logic      [  CRC_LANES-1:0][LANE_CNT_W-2:0] rank_o,
    output crc_lane_t [  CRC_LANES-1:0]                 lane_o,
    output logic      [    CHUNK_W-1:0]                 chunk_o
);

  typedef logic [CRC_CHUNKS-1:0] chunk_mask_t;
  typedef logic [CRC_LANES-1:0] lanes_t;

  // Largest pattern value of each chunk of four entries
  typedef logic [CRC_CHUNKS-1:0][INFO_W-1:0] chunk_max_t;

  function automatic chunk_max_t chunk_max();
    chunk_max_t largest = '0;
    for (int c = 0; c < CRC_CHUNKS; c++) begin
      for (int w = 0; w < CRC_LANES; w++) begin
        if (CRC_TABLE[c][w].position > largest[c]) begin
          largest[c] = CRC_TABLE[c][w].position;
        end
      end
    end
    return largest;
  endfunction

  localparam chunk_max_t ChunkMax = chunk_max();

  logic        [   INFO_W-1:0] offset_q;
  chunk_mask_t                 used_q;  // chunks holding kept entries
  logic        [  CHUNK_W-1:0] chunk_q;
  lanes_t                      kept_q;
  lanes_t                      done_q;
  crc_lane_t   [CRC_LANES-1:0] lane_q;

  // ==========================================================================
  // Next chunk with kept entries
  // ==========================================================================

  logic        [   INFO_W-1:0] offset;
  chunk_mask_t                 used;
  chunk_mask_t                 later;
  logic        [  CHUNK_W-1:0] next_chunk;
  logic                        next_found;

  assign offset = start_i ? offset_i : offset_q;

  always_comb begin
    for (int c = 0; c < CRC_CHUNKS; c++) begin
      used[c]  = (ChunkMax[c] >= offset_i);
      later[c] = start_i ? used[c] : (used_q[c] && CHUNK_W'(c) > chunk_q);
    end

    next_chunk = '0;
    next_found = 1'b0;
    for (int c = CRC_CHUNKS - 1; c >= 0; c--) begin
      if (later[c]) begin
        next_chunk = CHUNK_W'(c);
        next_found = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entries taken by a visit
  // ==========================================================================

  lanes_t                                 avail;
  lanes_t                                 take;
  logic   [CRC_LANES-1:0][LANE_CNT_W-1:0] lower;
  logic                                   advance;

  always_comb begin
    avail = kept_q & ~done_q;
    for (int w = 0; w < CRC_LANES; w++) begin
      lower[w] = '0;
      for (int v = 0; v < w; v++) begin
        lower[w] += LANE_CNT_W'(avail[v]);
      end
      take[w] = avail[w] && (LEAF_INFO_W'(lower[w]) < count_i);
    end
  end

  always_comb begin
    taken_o = '0;
    for (int w = 0; w < CRC_LANES; w++) begin
      taken_o += LANE_CNT_W'(take[w]);
      rank_o[w] = lower[w][LANE_CNT_W-2:0];
    end
  end

  assign advance = visit_i && (take == avail);
  assign take_o  = visit_i ? take : '0;
  assign lane_o  = lane_q;
  assign chunk_o = chunk_q;

  // ==========================================================================
  // Walk state
  // ==========================================================================

  table_entry_t [CRC_LANES-1:0] next_entry;
  lanes_t                       next_kept;

  always_comb begin
    next_entry = CRC_TABLE[next_chunk];
    for (int w = 0; w < CRC_LANES; w++) begin
      next_kept[w] = next_found && (next_entry[w].position >= offset);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || advance) begin
      for (int w = 0; w < CRC_LANES; w++) begin
        lane_q[w] <= next_entry[w].lane;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      used_q   <= '0;
      chunk_q  <= '0;
      kept_q   <= '0;
      done_q   <= '0;
    end else if (start_i) begin
      offset_q <= offset_i;
      used_q   <= used;
      chunk_q  <= next_chunk;
      kept_q   <= next_kept;
      done_q   <= '0;
    end else if (advance) begin
      chunk_q <= next_chunk;
      kept_q  <= next_kept;
      done_q  <= '0;
    end else if (visit_i) begin
      done_q <= done_q | take;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(StartKnown, start_i)
  `BNG_ASSERT_KNOWN(VisitKnown, visit_i)
  `BNG_ASSERT(NoVisitAtStart, start_i |-> !visit_i)
  `BNG_ASSERT(VisitHasBits, visit_i |-> count_i != '0)
  `BNG_ASSERT(VisitWithinK, visit_i |-> avail != '0)
  `BNG_ASSERT(KeptWithinChunk, (done_q & ~kept_q) == '0)

endmodule

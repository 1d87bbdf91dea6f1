// ============================================================================
// bng_crc_kmap.sv : input-bit interleaver map PI(j) for one K
// ============================================================================

`include "bng_assert.svh"

module bng_crc_kmap
  import bng_pkg::*;
  import bng_tables_pkg::IIL_SIZE;
  import bng_tables_pkg::IIL_PATTERN_MAX;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic [  K_W-1:0]             k_i,
    output logic                         done_o,
    output logic [K_MAX-1:0][INFO_W-1:0] kmap_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Blocks = IIL_SIZE / Lanes;  // 41
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned PrefixW = $clog2(Lanes + 1);
  localparam int unsigned LastBlock = Blocks - 1;

  typedef logic [INFO_W-1:0] info_t;

  // Pattern padded to a power of two, so no read falls outside the table
  localparam int unsigned PadSize = 1 << (BlockW + $clog2(Lanes));

  typedef info_t [PadSize-1:0] pattern_t;

  function automatic pattern_t pad_pattern();
    pattern_t padded = '0;
    for (int t = 0; t < IIL_SIZE; t++) begin
      padded[t] = info_t'(IIL_PATTERN_MAX[t]);
    end
    return padded;
  endfunction

  localparam pattern_t Pattern = pad_pattern();

  logic                busy_q;
  logic                done_q;
  logic  [ BlockW-1:0] block_q;
  info_t               offset_q;  // 164 - K
  info_t               count_q;  // entries kept so far
  info_t [  K_MAX-1:0] map_q;

  // ==========================================================================
  // Scan of the pattern, four entries a cycle
  // ==========================================================================

  info_t [  Lanes-1:0] entry;
  logic  [  Lanes-1:0] keep;
  info_t [  Lanes-1:0] target;
  logic  [PrefixW-1:0] kept;

  always_comb begin
    kept = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      entry[lane]  = Pattern[{block_q, 2'(lane)}];
      keep[lane]   = busy_q && (entry[lane] >= offset_q);
      target[lane] = count_q + info_t'(kept);
      kept         = kept + PrefixW'(keep[lane]);
    end
  end

  // ==========================================================================
  // Map entries
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int j = 0; j < K_MAX; j++) begin
        if (keep[lane] && target[lane] == info_t'(j)) begin
          map_q[j] <= entry[lane] - offset_q;
        end
      end
    end
  end

  assign kmap_o = map_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      block_q  <= '0;
      offset_q <= '0;
      count_q  <= '0;
    end else if (start_i) begin
      busy_q   <= 1'b1;
      done_q   <= 1'b0;
      block_q  <= '0;
      offset_q <= info_t'(K_MAX) - info_t'(k_i);
      count_q  <= '0;
    end else if (busy_q) begin
      block_q <= block_q + 1'b1;
      count_q <= count_q + info_t'(kept);
      if (block_q == BlockW'(LastBlock)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(StartKnown, start_i)
  `BNG_ASSERT(NoRestartWhileBusy, start_i |-> !busy_q)
  `BNG_ASSERT(KInRange, start_i |-> (int'(k_i) >= A_MIN + CRC_LEN && int'(k_i) <= K_MAX))
  `BNG_ASSERT(CountMatchesK,
              busy_q && block_q == BlockW'(LastBlock) |=> count_q == info_t'(K_MAX) - offset_q)
  `BNG_ASSERT(WritesInRange,
              busy_q |-> (target[Lanes-1] + info_t'(keep[Lanes-1]) <= info_t'(K_MAX)))

endmodule

// ============================================================================
// bng_crc_paths.sv : per-slot syndromes, RNTI masks, flags and decided bits
// ============================================================================

`include "bng_assert.svh"

module bng_crc_paths
  import bng_pkg::*;
  import bng_crc_pkg::*;
#(
    parameter build_e Build = BUILD_UE
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode set-up
    input logic        start_i,
    input syndrome_t   seed_i,
    input rnti_table_t rntis_i,

    // Visit
    input logic                                     visit_i,
    input logic                                     first_i,
    input slot_map_t                                parent_i,
    input logic                                     last_i,
    input logic      [        L-1:0]                active_i,
    input logic      [CRC_LANES-1:0]                take_i,
    input crc_lane_t [CRC_LANES-1:0]                lane_i,
    input logic      [  CHUNK_W-1:0]                chunk_i,
    input logic      [        L-1:0][CRC_LANES-1:0] u_i,

    // Checks, the cycle after the visit
    output logic checking_o,
    output logic checked_o,
    output logic all_flagged_o,

    // Final choice
    output logic         [    L-1:0] flag_o,
    input  logic         [    L-1:0] chosen_i,
    output rnti_mask_t               chosen_mask_o,
    output logic         [A_MAX-1:0] chosen_row_o,
    output crc_residue_t             chosen_residue_o
);

  // ==========================================================================
  // Decided-bit rows
  // ==========================================================================

  // Bit p of a row is the decided bit of table entry P = p, so payload bit i
  // of a decode lands at p = i + 164 - K and is read out by a shift. The scan
  // build keeps CRC bits 8 to 23 as well, for the residue.
  localparam int unsigned ResidueBits = (Build == BUILD_SCAN) ? RESIDUE_BITS : 0;
  localparam int unsigned RowBits = A_MAX + ResidueBits;
  localparam int unsigned ResidueBase = A_MAX + CRC_LOW;

  typedef logic [RowBits-1:0] row_t;

  function automatic int unsigned row_position(int unsigned bit_index);
    return (bit_index < A_MAX) ? bit_index : bit_index - A_MAX + ResidueBase;
  endfunction

  logic [CRC_CHUNKS-1:0]                 chunk_hit;
  row_t                                  row_we;
  logic [   RowBits-1:0][LANE_CNT_W-2:0] row_lane;

  always_comb begin
    for (int c = 0; c < CRC_CHUNKS; c++) begin
      chunk_hit[c] = (chunk_i == CHUNK_W'(c));
    end

    for (int b = 0; b < RowBits; b++) begin
      int unsigned t;
      t           = int'(CRC_TABLE_INDEX[row_position(b)]);
      row_lane[b] = (LANE_CNT_W - 1)'(t % CRC_LANES);
      row_we[b]   = chunk_hit[t/CRC_LANES] && take_i[t%CRC_LANES];
    end
  end

  // ==========================================================================
  // Survivor permutation
  // ==========================================================================

  // A leaf's first visit applies the broadcasts since the previous leaf
  // before its own bits. pick[s][k] selects slot k's state for slot s, one
  // hot, so every permuted bit is an AND-OR of eight terms.
  logic [L-1:0][L-1:0] pick;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      pick[s] = (visit_i && first_i) ? (L'(1) << parent_i[s]) : (L'(1) << s);
    end
  end

  // ==========================================================================
  // Syndrome and row update
  // ==========================================================================

  syndrome_t [L-1:0] syn_q;
  row_t      [L-1:0] row_q;
  syndrome_t [L-1:0] syn_d;
  row_t      [L-1:0] row_d;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      row_t kept;

      syn_d[s] = '0;
      kept     = '0;
      for (int k = 0; k < L; k++) begin
        syn_d[s] |= pick[s][k] ? syn_q[k] : '0;
        kept |= pick[s][k] ? row_q[k] : '0;
      end

      for (int w = 0; w < CRC_LANES; w++) begin
        if (take_i[w] && lane_i[w].payload && u_i[s][w]) begin
          syn_d[s] ^= lane_i[w].column;
        end
      end

      for (int b = 0; b < RowBits; b++) begin
        row_d[s][b] = row_we[b] ? u_i[s][row_lane[b]] : kept[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      syn_q <= {L{seed_i}};
    end else begin
      syn_q <= syn_d;
    end
    row_q <= row_d;
  end

  // ==========================================================================
  // CRC checks, the cycle after the visit
  // ==========================================================================

  // The interleaver places every CRC bit after the payload bits it depends
  // on, so a check made after its own visit sees the same syndrome bit as
  // one made at the end of the leaf.
  logic                                      check_q;
  logic                                      check_last_q;
  logic       [        L-1:0]                check_active_q;
  logic       [CRC_LANES-1:0]                check_low_q;
  logic       [CRC_LANES-1:0]                check_rnti_q;
  logic       [CRC_LANES-1:0][   SBIT_W-1:0] check_sbit_q;
  rnti_mask_t [CRC_LANES-1:0]                check_value_q;
  logic       [        L-1:0][CRC_LANES-1:0] check_u_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= 1'b0;
      check_last_q <= 1'b0;
    end else begin
      check_q      <= visit_i;
      check_last_q <= visit_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    check_active_q <= active_i;
    check_u_q      <= u_i;
    for (int w = 0; w < CRC_LANES; w++) begin
      check_low_q[w] <= take_i[w] && !lane_i[w].payload && lane_i[w].crc_low;
      check_rnti_q[w] <= (Build == BUILD_UE) && take_i[w] && !lane_i[w].payload &&
                         !lane_i[w].crc_low;
      check_sbit_q[w] <= lane_i[w].sbit;
      for (int q = 0; q < NUM_RNTI; q++) begin
        check_value_q[w][q] <= rntis_i.value[q][lane_i[w].sbit[$clog2(RNTI_W)-1:0]];
      end
    end
  end

  function automatic logic syndrome_bit(syndrome_t syndrome, logic [SBIT_W-1:0] index);
    logic [(1<<SBIT_W)-1:0] padded;
    padded = (1 << SBIT_W)'(syndrome);
    return padded[index];
  endfunction

  rnti_mask_t [L-1:0] mask_q;
  logic       [L-1:0] flag_q;
  rnti_mask_t [L-1:0] mask_chk;
  logic       [L-1:0] flag_chk;
  logic               rnti_seen;

  always_comb begin
    rnti_seen = |check_rnti_q;

    for (int s = 0; s < L; s++) begin
      logic       low_fail;
      rnti_mask_t cleared;

      low_fail = 1'b0;
      cleared  = '0;
      for (int w = 0; w < CRC_LANES; w++) begin
        logic differs;
        differs = check_u_q[s][w] ^ syndrome_bit(syn_q[s], check_sbit_q[w]);
        if (check_low_q[w] && differs) begin
          low_fail = 1'b1;
        end
        if (check_rnti_q[w]) begin
          cleared |= {NUM_RNTI{differs}} ^ check_value_q[w];
        end
      end

      mask_chk[s] = mask_q[s];
      flag_chk[s] = flag_q[s];
      if (check_q) begin
        mask_chk[s] = mask_q[s] & ~cleared;
        flag_chk[s] = flag_q[s] || low_fail || (rnti_seen && mask_chk[s] == '0);
      end
    end
  end

  // Checks first, then the permutation of the next leaf's first visit
  rnti_mask_t [L-1:0] mask_d;
  logic       [L-1:0] flag_d;

  always_comb begin
    mask_d = '0;
    flag_d = '0;
    for (int s = 0; s < L; s++) begin
      for (int k = 0; k < L; k++) begin
        mask_d[s] |= pick[s][k] ? mask_chk[k] : '0;
        flag_d[s] |= pick[s][k] && flag_chk[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      flag_q <= '0;
    end else if (start_i) begin
      mask_q <= {L{rntis_i.valid}};
      flag_q <= '0;
    end else begin
      mask_q <= mask_d;
      flag_q <= flag_d;
    end
  end

  assign checking_o    = check_q;
  assign checked_o     = check_last_q;
  assign all_flagged_o = check_last_q && &(flag_chk | ~check_active_q);
  assign flag_o        = flag_q;

  // ==========================================================================
  // Chosen path
  // ==========================================================================

  always_comb begin
    row_t      row;
    syndrome_t syndrome;

    row           = '0;
    syndrome      = '0;
    chosen_mask_o = '0;
    for (int s = 0; s < L; s++) begin
      row |= chosen_i[s] ? row_q[s] : '0;
      syndrome |= chosen_i[s] ? syn_q[s] : '0;
      chosen_mask_o |= chosen_i[s] ? mask_q[s] : '0;
    end

    chosen_row_o     = row[A_MAX-1:0];
    chosen_residue_o = '0;
    if (Build == BUILD_SCAN) begin
      chosen_residue_o.crc      = RESIDUE_BITS'(row >> A_MAX);
      chosen_residue_o.syndrome = syndrome[RESIDUE_BITS-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Table entries whose decided bit a row keeps
  logic [CRC_LANES-1:0] stored;

  always_comb begin
    for (int w = 0; w < CRC_LANES; w++) begin
      stored[w] = lane_i[w].payload || (Build == BUILD_SCAN && !lane_i[w].crc_low);
    end
  end


  `BNG_ASSERT_KNOWN(VisitKnown, visit_i)
  `BNG_ASSERT(NoVisitAtStart, start_i |-> !visit_i && !check_q)
  `BNG_ASSERT(ChosenIsOneHot, $onehot0(chosen_i))
  `BNG_ASSERT(OneRowBitPerBit, $countones(row_we) == $countones(take_i & stored))

endmodule

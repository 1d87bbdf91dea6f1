// ============================================================================
// bng_psum.sv : per-path partial sums
// ============================================================================

`include "bng_assert.svh"

module bng_psum
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog  = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW   = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned TopStage = LOG_N_MAX - 1,
    localparam int unsigned SumBits  = (2 ** (TopStage + 1)) - 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  sel_valid_i,
    input  logic [      L-1:0][       SLOT_W-1:0] parent_i,
    input  logic                                  we_i,
    input  logic [LOG_N_W-1:0]                    leaf_log_i,
    input  logic [LOG_N_W-1:0]                    level_i,
    input  logic [      L-1:0][LEAF_INFO_MAX-1:0] x_i,
    input  logic [LOG_N_W-1:0]                    rd_stage_i,
    input  logic [ ChunkW-1:0]                    rd_chunk_i,
    output logic [      L-1:0][   LANE_ELEMS-1:0] rd_o
);

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Each slot holds its own store, update and read port, and inherits from
  // the stores of the others, which it takes in index order.
  logic [L-1:0][SumBits-1:0] sum;

  for (genvar k = 0; k < L; k++) begin : gen_slot
    logic [L-2:0][SumBits-1:0] peer_sum;

    for (genvar j = 0; j < L - 1; j++) begin : gen_peer
      localparam int unsigned Peer = (j < k) ? j : j + 1;

      assign peer_sum[j] = sum[Peer];
    end

    bng_psum_slot #(
        .Slot(k)
    ) u_slot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .sel_valid_i(sel_valid_i),
        .parent_i   (parent_i[k]),
        .peer_sum_i (peer_sum),
        .we_i       (we_i),
        .leaf_log_i (leaf_log_i),
        .level_i    (level_i),
        .x_i        (x_i[k]),
        .rd_stage_i (rd_stage_i),
        .rd_chunk_i (rd_chunk_i),
        .sum_o      (sum[k]),
        .rd_o       (rd_o[k])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(LevelAboveLeaf, we_i |-> (level_i >= leaf_log_i) && (int'(level_i) <= TopStage))
  `BNG_ASSERT_KNOWN(WriteKnown, we_i)

endmodule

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

  // Stage j holds the 2^j bits of the last finished left child of that size
  function automatic int unsigned stage_base(int unsigned stage);
    return (2 ** stage) - 1;
  endfunction

  function automatic int unsigned stage_chunks(int unsigned stage);
    return (stage > ElemLog) ? 2 ** (stage - ElemLog) : 1;
  endfunction

  logic [L-1:0][SumBits-1:0] sum_q;
  logic [L-1:0][SumBits-1:0] sum_d;

  // ==========================================================================
  // Update
  // ==========================================================================

  // A finished leaf of size 2^leaf_log is combined up through every right
  // child above it, and the result is stored at the first left child.
  for (genvar k = 0; k < L; k++) begin : gen_slot
    logic [SumBits-1:0] inherited;

    assign inherited = sel_valid_i ? sum_q[parent_i[k]] : sum_q[k];

    for (genvar j = 0; j <= TopStage; j++) begin : gen_level
      logic [2**j-1:0] beta;

      for (genvar i = 0; i < 2 ** j; i++) begin : gen_bit
        if (j == 0) begin : gen_leaf_only
          assign beta[i] = x_i[k][i];
        end else if (i < 2 ** (j - 1)) begin : gen_xor
          assign beta[i] = (leaf_log_i == j) ? x_i[k][i%LEAF_INFO_MAX] : inherited[stage_base(
              j-1
          )+i] ^ gen_level[j-1].beta[i];
        end else begin : gen_pass
          assign beta[i] = (leaf_log_i == j) ? x_i[k][i%LEAF_INFO_MAX]
                                             : gen_level[j-1].beta[i-2**(j-1)];
        end
      end

      assign sum_d[k][stage_base(
          j
      )+:2**j] = (we_i && (level_i == j)) ? beta : inherited[stage_base(
          j
      )+:2**j];
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  for (genvar k = 0; k < L; k++) begin : gen_read
    always_comb begin
      rd_o[k] = '0;
      for (int unsigned j = 0; j <= TopStage; j++) begin
        for (int unsigned c = 0; c < stage_chunks(j); c++) begin
          for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
            if ((LANE_ELEMS * c + e < 2 ** j) && (int'(rd_stage_i) == j) && (int'(rd_chunk_i) == c)) begin
              rd_o[k][e] = sum_q[k][stage_base(j)+LANE_ELEMS*c+e];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(LevelAboveLeaf, we_i |-> (level_i >= leaf_log_i) && (int'(level_i) <= TopStage))
  // Leaves wider than x_i repeat it, which is exact only for constant leaves
  logic [L-1:0] x_constant;

  for (genvar k = 0; k < L; k++) begin : gen_constant
    assign x_constant[k] = (x_i[k] == '0) || (x_i[k] == '1);
  end

  `BNG_ASSERT(WideLeavesConstant, (we_i && (int'(leaf_log_i) > $clog2(LEAF_INFO_MAX)
                                  )) |-> (x_constant == '1))
  `BNG_ASSERT_KNOWN(WriteKnown, we_i)

endmodule

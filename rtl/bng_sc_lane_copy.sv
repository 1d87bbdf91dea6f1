// ============================================================================
// bng_sc_lane_copy.sv : tree stage copy of one path lane
// ============================================================================

`include "bng_assert.svh"

module bng_sc_lane_copy
  import bng_pkg::*;
#(
    localparam int unsigned TopStage  = LOG_N_MAX - 1,
    localparam int unsigned ElemLog   = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW    = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned StoreLlrs = (2 ** (TopStage + 1)) - 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  step_valid_i,
    input  logic [   LOG_N_W-1:0] step_stage_i,
    input  logic [    ChunkW-1:0] step_chunk_i,
    input  logic                  write_en_i,
    input  logic [   LOG_N_W-1:0] write_stage_i,
    input  llr_t [LANE_ELEMS-1:0] write_llr_i,
    output llr_t [LANE_ELEMS-1:0] read_a_o,
    output llr_t [LANE_ELEMS-1:0] read_b_o
);

  // Stage s holds the 2^s LLRs of the node of that size at offset 2^s - 2.
  // Stage 0 is not stored, because size-1 nodes are always leaves and take
  // the step output.
  function automatic int unsigned stage_base(int unsigned stage);
    return (2 ** stage) - 2;
  endfunction

  llr_t [ StoreLlrs-1:0] store_q;

  // ==========================================================================
  // Read port
  // ==========================================================================

  llr_t [LANE_ELEMS-1:0] read_a;
  llr_t [LANE_ELEMS-1:0] read_b;

  // One-hot over (stage, chunk)
  always_comb begin
    read_a = '0;
    read_b = '0;
    for (int unsigned s = 1; s <= TopStage; s++) begin
      for (int unsigned c = 0; c < step_chunks(s); c++) begin
        for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
          if ((LANE_ELEMS * c + e < 2 ** (s - 1)) && (int'(step_stage_i) == s) && (int'(step_chunk_i) == c)) begin
            read_a[e] = store_q[stage_base(s)+LANE_ELEMS*c+e];
            read_b[e] = store_q[stage_base(s)+2**(s-1)+LANE_ELEMS*c+e];
          end
        end
      end
    end
  end

  assign read_a_o = read_a;
  assign read_b_o = read_b;

  // ==========================================================================
  // Write port
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      for (int unsigned s = 1; s <= TopStage; s++) begin
        for (int unsigned i = 0; i < 2 ** s; i++) begin
          if ((int'(write_stage_i) == s) && (int'(step_chunk_i) == i / LANE_ELEMS)) begin
            store_q[stage_base(s)+i] <= write_llr_i[i%LANE_ELEMS];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(WriteOnStep, write_en_i |-> step_valid_i)
  `BNG_ASSERT(WriteStageStored,
              write_en_i |-> (write_stage_i >= 1) && (int'(write_stage_i) <= TopStage))
  `BNG_ASSERT_KNOWN(WriteEnKnown, write_en_i)

`ifdef BNG_ASSERT_ON
  // The crossbar lets any slot read this copy, so a write into the elements
  // of the stage being read would hand a slot the new LLRs of another path.
  // A read of chunk c takes chunk c of both halves of its stage, so a write
  // of chunk c of the same stage meets it when the chunk starts in the lower
  // half. Stages occupy disjoint elements.
  logic write_under_read;

  assign write_under_read = write_en_i && step_valid_i && (write_stage_i == step_stage_i) &&
                            ((int'(LANE_ELEMS) * int'(step_chunk_i)) < (2 ** (int'(step_stage_i) - 1)));

  `BNG_ASSERT(NoWriteUnderRead, !write_under_read)
`endif

endmodule

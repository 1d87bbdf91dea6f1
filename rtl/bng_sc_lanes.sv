// ============================================================================
// bng_sc_lanes.sv : path LLR stages, pointer tables and f/g lanes
// ============================================================================

`include "bng_assert.svh"

module bng_sc_lanes
  import bng_pkg::*;
#(
    localparam int unsigned TopStage  = LOG_N_MAX - 1,
    localparam int unsigned ElemLog   = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW    = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned StoreLlrs = (2 ** (TopStage + 1)) - 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               dec_start_i,
    input  logic [LOG_N_W-1:0]                 n_log2_i,
    input  llr_t [  N_MAX-1:0]                 chan_llr_i,
    input  logic                               step_valid_i,
    input  logic                               step_right_i,
    input  logic                               step_root_i,
    input  logic [LOG_N_W-1:0]                 step_stage_i,
    input  logic [ ChunkW-1:0]                 step_chunk_i,
    input  logic [      L-1:0][LANE_ELEMS-1:0] beta_i,
    input  logic [      L-1:0]                 active_i,
    input  logic                               sel_valid_i,
    input  logic [      L-1:0][    SLOT_W-1:0] sel_parent_i,
    output llr_t [      L-1:0][LANE_ELEMS-1:0] child_llr_o
);

  // ==========================================================================
  // Layout
  // ==========================================================================

  // Stage s holds the 2^s LLRs of the node of that size. Stage 0 is never
  // read, because size-1 nodes are always leaves and take the step output.
  function automatic int unsigned stage_base(int unsigned stage);
    return (2 ** stage) - 2;
  endfunction

  // Cycles of a step whose parent has size 2^stage
  function automatic int unsigned stage_chunks(int unsigned stage);
    return (stage - 1 > ElemLog) ? 2 ** (stage - 1 - ElemLog) : 1;
  endfunction

  function automatic llr_t f_min(llr_t a, llr_t b);
    logic [LLR_W-1:0] mag_a;
    logic [LLR_W-1:0] mag_b;
    logic [LLR_W-1:0] mag;
    mag_a = a[LLR_W-1] ? -a : a;
    mag_b = b[LLR_W-1] ? -b : b;
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[LLR_W-1] ^ b[LLR_W-1]) ? -mag : mag;
  endfunction

  function automatic llr_t g_sum(llr_t a, llr_t b, logic beta);
    logic signed [LLR_W:0] sum;
    sum = beta ? ((LLR_W + 1)'(b) - (LLR_W + 1)'(a)) : ((LLR_W + 1)'(b) + (LLR_W + 1)'(a));
    if (int'(sum) > LLR_MAX) begin
      return llr_t'(LLR_MAX);
    end else if (int'(sum) < -LLR_MAX) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(sum);
  endfunction

  logic [LOG_N_W-1:0] write_stage;
  logic [L-1:0] write_en;

  assign write_stage = step_stage_i - 1'b1;

  for (genvar w = 0; w < L; w++) begin : gen_write_en
    assign write_en[w] = step_valid_i && active_i[w] && (write_stage != '0);
  end

  // ==========================================================================
  // Channel operands
  // ==========================================================================

  // The root is shared by every path, so it bypasses the crossbar
  llr_t [LANE_ELEMS-1:0] chan_a;
  llr_t [LANE_ELEMS-1:0] chan_b;

  always_comb begin
    chan_a = '0;
    chan_b = '0;
    for (int unsigned n = LOG_N_MIN; n <= LOG_N_MAX; n++) begin
      for (int unsigned c = 0; c < stage_chunks(n); c++) begin
        for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
          if ((LANE_ELEMS * c + e < 2 ** (n - 1)) && (int'(n_log2_i) == n) && (int'(step_chunk_i) == c)) begin
            chan_a[e] = chan_llr_i[LANE_ELEMS*c+e];
            chan_b[e] = chan_llr_i[2**(n-1)+LANE_ELEMS*c+e];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage copies
  // ==========================================================================

  llr_t [L-1:0][LANE_ELEMS-1:0] copy_a;
  llr_t [L-1:0][LANE_ELEMS-1:0] copy_b;

  for (genvar w = 0; w < L; w++) begin : gen_copy
    llr_t [ StoreLlrs-1:0] store_q;
    llr_t [LANE_ELEMS-1:0] read_a;
    llr_t [LANE_ELEMS-1:0] read_b;

    // Read port, one-hot over (stage, chunk)
    always_comb begin
      read_a = '0;
      read_b = '0;
      for (int unsigned s = 1; s <= TopStage; s++) begin
        for (int unsigned c = 0; c < stage_chunks(s); c++) begin
          for (int unsigned e = 0; e < LANE_ELEMS; e++) begin
            if ((LANE_ELEMS * c + e < 2 ** (s - 1)) && (int'(step_stage_i) == s) && (int'(step_chunk_i) == c)) begin
              read_a[e] = store_q[stage_base(s)+LANE_ELEMS*c+e];
              read_b[e] = store_q[stage_base(s)+2**(s-1)+LANE_ELEMS*c+e];
            end
          end
        end
      end
    end

    assign copy_a[w] = read_a;
    assign copy_b[w] = read_b;

    // Write port, own lane only
    always_ff @(posedge clk_i) begin
      if (write_en[w]) begin
        for (int unsigned s = 1; s <= TopStage; s++) begin
          for (int unsigned i = 0; i < 2 ** s; i++) begin
            if ((int'(write_stage) == s) && (int'(step_chunk_i) == i / LANE_ELEMS)) begin
              store_q[stage_base(s)+i] <= child_llr_o[w][i%LANE_ELEMS];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pointer tables
  // ==========================================================================

  logic [L-1:0][TopStage:1][SLOT_W-1:0] ptr_q;
  logic [L-1:0][TopStage:1][SLOT_W-1:0] ptr_d;
  logic [L-1:0][TopStage:1][SLOT_W-1:0] ptr_own;
  logic [L-1:0][SLOT_W-1:0] read_copy;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned s = 1; s <= TopStage; s++) begin
        ptr_own[k][s] = SLOT_W'(k);
      end
    end
  end

  always_comb begin
    ptr_d = ptr_q;
    if (dec_start_i) begin
      ptr_d = ptr_own;
    end else if (sel_valid_i) begin
      for (int unsigned k = 0; k < L; k++) begin
        ptr_d[k] = ptr_q[sel_parent_i[k]];
      end
    end else begin
      for (int unsigned k = 0; k < L; k++) begin
        for (int unsigned s = 1; s <= TopStage; s++) begin
          if (write_en[k] && (int'(write_stage) == s)) begin
            ptr_d[k][s] = SLOT_W'(k);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= ptr_own;
    end else begin
      ptr_q <= ptr_d;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      read_copy[k] = '0;
      for (int unsigned s = 1; s <= TopStage; s++) begin
        if (int'(step_stage_i) == s) begin
          read_copy[k] = ptr_q[k][s];
        end
      end
    end
  end

  // ==========================================================================
  // Crossbar and f/g elements
  // ==========================================================================

  for (genvar k = 0; k < L; k++) begin : gen_lane
    llr_t [LANE_ELEMS-1:0] op_a;
    llr_t [LANE_ELEMS-1:0] op_b;

    always_comb begin
      op_a = '0;
      op_b = '0;
      if (step_root_i) begin
        op_a = chan_a;
        op_b = chan_b;
      end else begin
        for (int unsigned w = 0; w < L; w++) begin
          if (int'(read_copy[k]) == w) begin
            op_a = copy_a[w];
            op_b = copy_b[w];
          end
        end
      end
    end

    for (genvar e = 0; e < LANE_ELEMS; e++) begin : gen_elem
      assign child_llr_o[k][e] = step_right_i ? g_sum(
          op_a[e], op_b[e], beta_i[k][e]
      ) : f_min(
          op_a[e], op_b[e]
      );
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [L-1:0] read_inactive;
  logic [L-1:0] write_under_read;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      read_inactive[k]    = active_i[k] && !active_i[read_copy[k]];
      write_under_read[k] = active_i[k] && write_en[read_copy[k]] && (write_stage == step_stage_i);
    end
  end

  `BNG_ASSERT(StepNotWithSelect, !(step_valid_i && (sel_valid_i || dec_start_i)))
  `BNG_ASSERT(StageInRange, step_valid_i |-> (step_stage_i >= 1) && (step_stage_i <= n_log2_i))
  `BNG_ASSERT(RootIsCode, step_valid_i |-> (step_root_i == (step_stage_i == n_log2_i)))
  `BNG_ASSERT(ChunkInRange, step_valid_i |-> (int'(step_chunk_i) < stage_chunks(int'(step_stage_i)
                            )))
  `BNG_ASSERT(ReadCopyActive, (step_valid_i && !step_root_i) |-> (read_inactive == '0))
  `BNG_ASSERT(NoWriteUnderRead, (step_valid_i && !step_root_i) |-> (write_under_read == '0))
  `BNG_ASSERT(SlotZeroActive, step_valid_i |-> active_i[0])
  `BNG_ASSERT_KNOWN(StepKnown, step_valid_i)

endmodule

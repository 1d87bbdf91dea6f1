// ============================================================================
// bng_sc_lanes.sv : path LLR stages, pointer tables and f/g lanes
// ============================================================================

`include "bng_assert.svh"

module bng_sc_lanes
  import bng_pkg::*;
#(
    localparam int unsigned TopStage = LOG_N_MAX - 1,
    localparam int unsigned ElemLog  = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW   = LOG_N_MAX - 1 - ElemLog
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
      for (int unsigned c = 0; c < step_chunks(n); c++) begin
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

  // Each lane writes its own copy only
  for (genvar w = 0; w < L; w++) begin : gen_copy
    bng_sc_lane_copy u_copy (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .step_valid_i (step_valid_i),
        .step_stage_i (step_stage_i),
        .step_chunk_i (step_chunk_i),
        .write_en_i   (write_en[w]),
        .write_stage_i(write_stage),
        .write_llr_i  (child_llr_o[w]),
        .read_a_o     (copy_a[w]),
        .read_b_o     (copy_b[w])
    );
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
    bng_sc_lane_fg u_fg (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_valid_i(step_valid_i),
        .step_right_i(step_right_i),
        .step_root_i (step_root_i),
        .read_copy_i (read_copy[k]),
        .copy_a_i    (copy_a),
        .copy_b_i    (copy_b),
        .chan_a_i    (chan_a),
        .chan_b_i    (chan_b),
        .beta_i      (beta_i[k]),
        .child_llr_o (child_llr_o[k])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [L-1:0] read_inactive;

  always_comb begin
    for (int unsigned k = 0; k < L; k++) begin
      read_inactive[k] = active_i[k] && !active_i[read_copy[k]];
    end
  end

  `BNG_ASSERT(StepNotWithSelect, !(step_valid_i && (sel_valid_i || dec_start_i)))
  `BNG_ASSERT(StageInRange, step_valid_i |-> (step_stage_i >= 1) && (step_stage_i <= n_log2_i))
  `BNG_ASSERT(RootIsCode, step_valid_i |-> (step_root_i == (step_stage_i == n_log2_i)))
  `BNG_ASSERT(ChunkInRange, step_valid_i |-> (int'(step_chunk_i) < step_chunks(int'(step_stage_i))))
  `BNG_ASSERT(ReadCopyActive, (step_valid_i && !step_root_i) |-> (read_inactive == '0))
  `BNG_ASSERT(SlotZeroActive, step_valid_i |-> active_i[0])
  `BNG_ASSERT_KNOWN(StepKnown, step_valid_i)

endmodule

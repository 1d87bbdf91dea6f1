// ============================================================================
// bng_crc.sv : distributed CRC, final choice and result register
// ============================================================================

`include "bng_assert.svh"

module bng_crc
  import bng_pkg::*;
  import bng_crc_pkg::*;
  import bng_crc_tables_pkg::CRC_SEED;
  import bng_crc_tables_pkg::CRC_SEED_SIZE;
#(
    parameter build_e Build = BUILD_UE
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode set-up
    input logic      dec_start_i,
    input core_job_t dec_job_i,

    // Selection and leaves
    input  logic       sel_valid_i,
    input  sel_bcast_t sel_i,
    input  logic       leaf_valid_i,
    input  leaf_info_t leaf_i,
    output logic       flag_valid_o,
    output logic       all_flagged_o,

    // Final choice
    input  logic            dec_end_i,
    input  logic            early_i,
    input  metric_t [L-1:0] metrics_i,
    input  logic    [L-1:0] active_i,
    output logic            final_wait_o,
    output logic            dec_release_o,

    // Result
    output logic         result_valid_o,
    output core_result_t result_o,
    output crc_residue_t residue_o,
    input  logic         result_ready_i
);

  localparam int unsigned ShiftW = $clog2(A_MAX + 1);

  typedef logic [A_MAX-1:0] payload_t;

  // Seeds padded to the index range, so no read falls outside the table
  localparam int unsigned SeedSlots = 1 << A_W;

  typedef syndrome_t [SeedSlots-1:0] seed_table_t;

  function automatic seed_table_t pad_seeds();
    seed_table_t padded = '0;
    for (int a = 0; a < CRC_SEED_SIZE; a++) begin
      padded[a] = CRC_SEED[a];
    end
    return padded;
  endfunction

  localparam seed_table_t Seeds = pad_seeds();

  localparam margin_t MarginMax = {1'b0, {(MARGIN_W - 1) {1'b1}}};
  localparam margin_t MarginMin = {1'b1, {(MARGIN_W - 1) {1'b0}}};

  // ==========================================================================
  // Leaves waiting for their checks
  // ==========================================================================

  logic                                       visit;
  logic                                       first;
  slot_map_t                                  parent;
  logic      [          L-1:0]                visit_active;
  logic      [LEAF_INFO_W-1:0]                count;
  logic      [          L-1:0][CRC_LANES-1:0] source_u;
  logic      [ LANE_CNT_W-1:0]                taken;
  logic                                       queue_idle;
  logic                                       pending;

  bng_crc_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_start_i (dec_start_i),
      .sel_valid_i (sel_valid_i),
      .sel_parent_i(sel_i.parent),
      .sel_active_i(sel_i.active),
      .leaf_valid_i(leaf_valid_i),
      .leaf_count_i(leaf_i.count),
      .leaf_u_i    (leaf_i.u),
      .visit_o     (visit),
      .first_o     (first),
      .parent_o    (parent),
      .active_o    (visit_active),
      .count_o     (count),
      .u_o         (source_u),
      .taken_i     (taken),
      .idle_o      (queue_idle),
      .pending_o   (pending)
  );

  // ==========================================================================
  // Interleaver table in decoding order
  // ==========================================================================

  logic      [   INFO_W-1:0]                 offset;
  logic      [CRC_LANES-1:0]                 take;
  logic      [CRC_LANES-1:0][LANE_CNT_W-2:0] rank;
  crc_lane_t [CRC_LANES-1:0]                 lane;
  logic      [  CHUNK_W-1:0]                 chunk;

  assign offset = INFO_W'(K_MAX) - dec_job_i.code.k;

  bng_crc_table u_table (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (dec_start_i),
      .offset_i(offset),
      .visit_i (visit),
      .count_i (count),
      .take_o  (take),
      .taken_o (taken),
      .rank_o  (rank),
      .lane_o  (lane),
      .chunk_o (chunk)
  );

  // Lane w takes the leaf's next bit after the lanes below it
  logic [L-1:0][CRC_LANES-1:0] lane_u;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      for (int w = 0; w < CRC_LANES; w++) begin
        lane_u[s][w] = source_u[s][rank[w]];
      end
    end
  end

  // ==========================================================================
  // Path state and checks
  // ==========================================================================

  syndrome_t            seed;
  logic                 last;
  logic                 checking;
  logic                 checked;
  logic                 flagged_now;
  logic         [L-1:0] flag;
  logic         [L-1:0] fin_chosen_q;
  rnti_mask_t           chosen_mask;
  payload_t             chosen_row;
  crc_residue_t         chosen_residue;

  assign seed = Seeds[dec_job_i.job.a];
  assign last = (LEAF_INFO_W'(taken) == count);

  bng_crc_paths #(
      .Build(Build)
  ) u_paths (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (dec_start_i),
      .seed_i          (seed),
      .rntis_i         (dec_job_i.job.rntis),
      .visit_i         (visit),
      .first_i         (first),
      .parent_i        (parent),
      .last_i          (last),
      .active_i        (visit_active),
      .take_i          (take),
      .lane_i          (lane),
      .chunk_i         (chunk),
      .u_i             (lane_u),
      .checking_o      (checking),
      .checked_o       (checked),
      .all_flagged_o   (flagged_now),
      .flag_o          (flag),
      .chosen_i        (fin_chosen_q),
      .chosen_mask_o   (chosen_mask),
      .chosen_row_o    (chosen_row),
      .chosen_residue_o(chosen_residue)
  );

  // Early termination is this unit's own finding, whether the walk saw it
  // in time to stop or not
  logic early_q;
  logic drained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= 1'b0;
    end else if (dec_start_i) begin
      early_q <= 1'b0;
    end else if (flagged_now) begin
      early_q <= 1'b1;
    end
  end

  assign flag_valid_o  = checked;
  assign all_flagged_o = flagged_now || early_q;
  assign drained       = queue_idle && !checking;

  // ==========================================================================
  // Final choice
  // ==========================================================================

  crc_fin_state_e                fin_state_q;
  metric_t        [L-1:0]        fin_metric_q;
  logic           [L-1:0]        fin_active_q;
  logic           [L-1:0]        fin_eligible_q;
  logic                          fin_early_q;
  logic                          fin_detected_q;
  logic           [L-1:0][L-1:0] fin_precedes_q;
  margin_t                       fin_margin_q;
  logic                          latch;
  logic                          result_busy_q;

  // precedes[a][b]: slot a precedes slot b by metric, then by slot
  logic           [L-1:0][L-1:0] precedes;
  logic           [L-1:0]        chosen;

  always_comb begin
    precedes = '0;
    for (int a = 0; a < L; a++) begin
      for (int b = a + 1; b < L; b++) begin
        precedes[a][b] = (fin_metric_q[a] <= fin_metric_q[b]);
        precedes[b][a] = !precedes[a][b];
      end
    end

    for (int s = 0; s < L; s++) begin
      chosen[s] = fin_eligible_q[s];
      for (int r = 0; r < L; r++) begin
        if (r != s && fin_eligible_q[r] && !precedes[s][r]) begin
          chosen[s] = 1'b0;
        end
      end
    end
  end

  // Margin to the best other active slot, flagged or not
  logic    [     L-1:0] runner_up;
  metric_t              chosen_metric;
  metric_t              runner_up_metric;
  logic    [METRIC_W:0] margin_wide;
  margin_t              margin;

  always_comb begin
    chosen_metric    = '0;
    runner_up_metric = '0;
    for (int s = 0; s < L; s++) begin
      runner_up[s] = fin_active_q[s] && !fin_chosen_q[s];
      for (int r = 0; r < L; r++) begin
        if (r != s && fin_active_q[r] && !fin_chosen_q[r] && !fin_precedes_q[s][r]) begin
          runner_up[s] = 1'b0;
        end
      end
      chosen_metric |= fin_chosen_q[s] ? fin_metric_q[s] : '0;
      runner_up_metric |= runner_up[s] ? fin_metric_q[s] : '0;
    end

    margin_wide = {1'b0, runner_up_metric} - {1'b0, chosen_metric};
    if (runner_up == '0) begin
      margin = MarginMax;
    end else if (!margin_wide[METRIC_W] && margin_wide[METRIC_W-1]) begin
      margin = MarginMax;
    end else if (margin_wide[METRIC_W] && !margin_wide[METRIC_W-1]) begin
      margin = MarginMin;
    end else begin
      margin = margin_t'(margin_wide[METRIC_W-1:0]);
    end
  end

  // Ranking waits until every queued leaf has been checked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_q <= CRC_FIN_IDLE;
    end else begin
      case (fin_state_q)
        CRC_FIN_IDLE: begin
          if (dec_end_i && drained && !leaf_valid_i) begin
            fin_state_q <= CRC_FIN_RANK;
          end
        end
        CRC_FIN_RANK: fin_state_q <= CRC_FIN_MARGIN;
        CRC_FIN_MARGIN: fin_state_q <= CRC_FIN_READY;
        CRC_FIN_READY: begin
          if (latch) begin
            fin_state_q <= CRC_FIN_IDLE;
          end
        end
        default: fin_state_q <= CRC_FIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_state_q == CRC_FIN_IDLE) begin
      fin_metric_q   <= metrics_i;
      fin_active_q   <= active_i;
      fin_eligible_q <= early_q ? '0 : (active_i & ~flag);
      fin_early_q    <= early_q;
      fin_chosen_q   <= '0;
    end

    if (fin_state_q == CRC_FIN_RANK) begin
      fin_chosen_q   <= chosen;
      fin_detected_q <= (fin_eligible_q != '0);
      fin_precedes_q <= precedes;
    end

    if (fin_state_q == CRC_FIN_MARGIN) begin
      fin_margin_q <= margin;
    end
  end

  assign latch         = (fin_state_q == CRC_FIN_READY) && !result_busy_q;
  assign final_wait_o  = !latch;
  assign dec_release_o = latch;

  // ==========================================================================
  // Result register and payload readout
  // ==========================================================================

  // The chosen row holds payload bit i at i + 140 - A and is shifted down
  // by 16, 4 or 1 a cycle, in at most 13 cycles
  job_t                           res_job_q;
  logic                           res_detected_q;
  logic                           res_early_q;
  logic         [RNTI_SLOT_W-1:0] res_rnti_slot_q;
  logic         [     RNTI_W-1:0] res_rnti_q;
  margin_t                        res_margin_q;
  crc_residue_t                   res_residue_q;
  payload_t                       payload_q;
  logic         [     ShiftW-1:0] shift_q;
  logic                           reading_q;
  logic                           result_valid_q;

  logic         [RNTI_SLOT_W-1:0] rnti_slot;

  always_comb begin
    rnti_slot = '0;
    for (int q = NUM_RNTI - 1; q >= 0; q--) begin
      if (chosen_mask[q]) begin
        rnti_slot = RNTI_SLOT_W'(q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (latch) begin
      res_job_q       <= dec_job_i.job;
      res_detected_q  <= fin_detected_q;
      res_early_q     <= fin_early_q;
      res_residue_q   <= chosen_residue;
      payload_q       <= chosen_row;
      shift_q         <= ShiftW'(A_MAX) - dec_job_i.job.a;
      res_rnti_slot_q <= '0;
      res_rnti_q      <= '0;
      res_margin_q    <= '0;
      if (fin_detected_q) begin
        res_margin_q <= fin_margin_q;
        if (Build == BUILD_UE) begin
          res_rnti_slot_q <= rnti_slot;
          res_rnti_q      <= dec_job_i.job.rntis.value[rnti_slot];
        end
      end
    end else if (reading_q) begin
      if (shift_q >= ShiftW'(16)) begin
        payload_q <= payload_q >> 16;
        shift_q   <= shift_q - ShiftW'(16);
      end else if (shift_q >= ShiftW'(4)) begin
        payload_q <= payload_q >> 4;
        shift_q   <= shift_q - ShiftW'(4);
      end else if (shift_q != '0) begin
        payload_q <= payload_q >> 1;
        shift_q   <= shift_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_busy_q  <= 1'b0;
      reading_q      <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      if (latch) begin
        result_busy_q <= 1'b1;
        reading_q     <= 1'b1;
      end else if (reading_q) begin
        if (shift_q == '0) begin
          reading_q      <= 1'b0;
          result_valid_q <= 1'b1;
        end
      end else if (result_valid_q && result_ready_i) begin
        result_valid_q <= 1'b0;
        result_busy_q  <= 1'b0;
      end
    end
  end

  always_comb begin
    result_o           = '0;
    result_o.job       = res_job_q;
    result_o.detected  = res_detected_q;
    result_o.early     = res_early_q;
    result_o.rnti_slot = res_rnti_slot_q;
    result_o.rnti      = res_rnti_q;
    result_o.margin    = res_margin_q;
    result_o.payload   = payload_q;
  end

  assign result_valid_o = result_valid_q;
  assign residue_o      = res_residue_q;

  // The CRC state follows the parent map only. The choice bits arrive again as
  // u in leaf_info_t, and the decode end comes on dec_end_i.
  logic unused_inputs;

  assign unused_inputs = ^{sel_i.choice, leaf_i.last};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Visits of one leaf against the bound the queue depth rests on
`ifdef BNG_ASSERT_ON
  localparam int unsigned VisitW = 4;

  typedef logic [LEAF_INFO_MAX:0][VisitW-1:0] visit_bound_t;

  localparam visit_bound_t VisitBound = {
    VisitW'(13),
    VisitW'(13),
    VisitW'(12),
    VisitW'(12),
    VisitW'(12),
    VisitW'(12),
    VisitW'(11),
    VisitW'(11),
    VisitW'(11),
    VisitW'(11),
    VisitW'(10),
    VisitW'(10),
    VisitW'(9),
    VisitW'(9),
    VisitW'(9),
    VisitW'(8),
    VisitW'(8),
    VisitW'(7),
    VisitW'(7),
    VisitW'(7),
    VisitW'(6),
    VisitW'(6),
    VisitW'(6),
    VisitW'(6),
    VisitW'(5),
    VisitW'(5),
    VisitW'(4),
    VisitW'(4),
    VisitW'(3),
    VisitW'(3),
    VisitW'(2),
    VisitW'(1),
    VisitW'(0)
  };

  logic [     VisitW-1:0] visits_q;
  logic [LEAF_INFO_W-1:0] leaf_bits_q;
  logic [     VisitW-1:0] visits;
  logic [LEAF_INFO_W-1:0] leaf_bits;

  assign visits    = first ? VisitW'(1) : visits_q + 1'b1;
  assign leaf_bits = first ? count : leaf_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visits_q    <= '0;
      leaf_bits_q <= '0;
    end else if (visit) begin
      visits_q    <= visits;
      leaf_bits_q <= leaf_bits;
    end
  end

  `BNG_ASSERT(LeafVisitsBounded, visit && last |-> visits <= VisitBound[leaf_bits])
`endif

  `BNG_ASSERT_KNOWN(DecStartKnown, dec_start_i)
  `BNG_ASSERT_KNOWN(DecEndKnown, dec_end_i)
  `BNG_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `BNG_ASSERT_STABLE(ResultHeld, result_valid_o, result_ready_i, result_o)
  `BNG_ASSERT_STABLE(ResidueHeld, result_valid_o, result_ready_i, residue_o)
  `BNG_ASSERT(LeafAfterStart, dec_start_i |=> !leaf_valid_i)
  `BNG_ASSERT(StartWhenIdle, dec_start_i |-> fin_state_q == CRC_FIN_IDLE && drained)
  `BNG_ASSERT(DecEndHeld, dec_end_i && final_wait_o |=> dec_end_i)
  `BNG_ASSERT(LatchWithDecEnd, latch |-> dec_end_i)
  `BNG_ASSERT(NoLeafAfterEnd, fin_state_q != CRC_FIN_IDLE |-> !leaf_valid_i && !sel_valid_i)
  `BNG_ASSERT(WalkEndsEarlyOnlyWhenFlagged, dec_end_i && early_i |-> early_q || flagged_now)
  `BNG_ASSERT(BroadcastsApplied, dec_end_i && drained && !early_q |-> !pending)
  `BNG_ASSERT(ChosenIsOneHot, fin_state_q == CRC_FIN_MARGIN |-> $onehot0(fin_chosen_q))

  if (Build == BUILD_UE) begin : gen_ue_checks
    `BNG_ASSERT(UnflaggedHasRnti,
                fin_state_q == CRC_FIN_READY && fin_detected_q |-> chosen_mask != '0)
  end

endmodule

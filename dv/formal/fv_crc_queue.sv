// ============================================================================
// fv_crc_queue.sv : formal harness of the CRC leaf queue
// ============================================================================

// With BNG_FV_WALK_SPACING the leaves keep the spacing that crc_walk proves
// of the walk, and the margin checker runs. Without it they keep only the
// spacing that Bingen-SCL Unit Interfaces, section 10.2, requires.
module fv_crc_queue
  import bng_pkg::*;
  import bng_crc_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       dec_start_i,
    input logic                                       sel_valid_i,
    input slot_map_t                                  sel_parent_i,
    input logic      [          L-1:0]                sel_active_i,
    input logic                                       leaf_valid_i,
    input logic      [LEAF_INFO_W-1:0]                leaf_count_i,
    input logic      [          L-1:0][LEAF_INFO_MAX-1:0] leaf_u_i,
    input logic      [ LANE_CNT_W-1:0]                taken_i
);

  // ==========================================================================
  // Queue under test
  // ==========================================================================

  logic                                       visit;
  logic                                       first;
  slot_map_t                                  parent;
  logic      [          L-1:0]                active;
  logic      [LEAF_INFO_W-1:0]                count;
  logic      [          L-1:0][CRC_LANES-1:0] source_u;
  logic                                       idle;
  logic                                       pending;

  bng_crc_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dec_start_i (dec_start_i),
      .sel_valid_i (sel_valid_i),
      .sel_parent_i(sel_parent_i),
      .sel_active_i(sel_active_i),
      .leaf_valid_i(leaf_valid_i),
      .leaf_count_i(leaf_count_i),
      .leaf_u_i    (leaf_u_i),
      .visit_o     (visit),
      .first_o     (first),
      .parent_o    (parent),
      .active_o    (active),
      .count_o     (count),
      .u_o         (source_u),
      .taken_i     (taken_i),
      .idle_o      (idle),
      .pending_o   (pending)
  );

  // ==========================================================================
  // Table walk as the queue sees it
  // ==========================================================================

  // In place of bng_crc_table, a visit takes one to four of the bits left,
  // and a leaf of b bits ends by its VisitBound[b]-th visit. The bound is the
  // table of Bingen-SCL Decoder Core, section 5.1, which LeafVisitsBounded in
  // bng_crc asserts in every simulation.
  localparam int unsigned VisitW = 4;

  typedef logic [LEAF_INFO_MAX:0][VisitW-1:0] visit_bound_t;

  localparam visit_bound_t VisitBound = {
    4'd13,
    4'd13,
    4'd12,
    4'd12,
    4'd12,
    4'd12,
    4'd11,
    4'd11,
    4'd11,
    4'd11,
    4'd10,
    4'd10,
    4'd9,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd3,
    4'd2,
    4'd1,
    4'd0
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

  // ==========================================================================
  // Leaf spacing
  // ==========================================================================

  localparam int unsigned GapW   = 5;
  localparam int unsigned Rounds = L - 1;

  logic [GapW-1:0] gap_q;
  logic            first_leaf_q;
  logic            started_q;
  logic [GapW-1:0] gap_needed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= '1;
      first_leaf_q <= 1'b0;
      started_q    <= 1'b0;
    end else if (dec_start_i) begin
      gap_q        <= GapW'(1);
      first_leaf_q <= 1'b1;
      started_q    <= 1'b1;
    end else if (leaf_valid_i) begin
      gap_q        <= GapW'(1);
      first_leaf_q <= 1'b0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

`ifdef BNG_FV_WALK_SPACING
  // The walk's spacing, from the previous leaf or the decode start
  always_comb begin
    if (leaf_count_i >= LEAF_INFO_W'(Rounds)) begin
      gap_needed = GapW'(2 * Rounds + 2);
    end else if (leaf_count_i > LEAF_INFO_W'(1)) begin
      gap_needed = GapW'(2 * leaf_count_i + 2);
    end else begin
      gap_needed = GapW'(4);
    end
  end
`else
  // The required spacing, and two cycles from the decode start
  always_comb begin
    if (first_leaf_q) begin
      gap_needed = GapW'(2);
    end else if (leaf_count_i >= LEAF_INFO_W'(Rounds)) begin
      gap_needed = GapW'(2 * Rounds);
    end else if (leaf_count_i > LEAF_INFO_W'(1)) begin
      gap_needed = GapW'(2 * leaf_count_i);
    end else begin
      gap_needed = GapW'(2);
    end
  end
`endif

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // The initial value marks the first cycle of a proof, which starts in reset
  logic booted_q = 1'b0;

  always_ff @(posedge clk_i) begin
    booted_q <= 1'b1;
  end

  logic start_when_idle;
  logic leaf_in_decode;
  logic leaf_size;
  logic leaf_spacing;
  logic visit_takes;
  logic visits_bounded;

  assign start_when_idle = !dec_start_i || (idle && !leaf_valid_i);
  assign leaf_in_decode = !leaf_valid_i || started_q;
  assign leaf_size = !leaf_valid_i ||
      ((leaf_count_i != '0) && (leaf_count_i <= LEAF_INFO_W'(LEAF_INFO_MAX)));
  assign leaf_spacing = !leaf_valid_i || (gap_q >= gap_needed);
  assign visit_takes = !visit || ((taken_i != '0) && (taken_i <= LANE_CNT_W'(CRC_LANES)) &&
      (LEAF_INFO_W'(taken_i) <= count));
  assign visits_bounded = !visit || (visits < VisitBound[leaf_bits]) ||
      (LEAF_INFO_W'(taken_i) == count);

  always_comb begin
    if (!booted_q) begin
      StartInReset : assume (!rst_ni);
    end
    if (rst_ni) begin
      StartWhenIdle : assume (start_when_idle);
      LeafInDecode : assume (leaf_in_decode);
      LeafSize : assume (leaf_size);
      LeafSpacing : assume (leaf_spacing);
      VisitTakesBits : assume (visit_takes);
      LeafVisitsBounded : assume (visits_bounded);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Also concurrent assertions of bng_crc_queue
  logic never_full;
  logic waiting_fits;

  assign never_full   = !u_queue.queue_push || !u_queue.queue_full;
  assign waiting_fits = !u_queue.queue_push || (leaf_count_i <= LEAF_INFO_W'(QUEUE_BITS));

  always_comb begin
    if (rst_ni && booted_q) begin
      QueueNeverFull : assert (never_full);
      WaitingLeafFits : assert (waiting_fits);
    end
  end

`ifdef BNG_FV_WALK_SPACING
  bng_fv_crc_walk #(
      .CheckRounds(1'b0)
  ) u_fv_crc_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dec_start_i  (dec_start_i),
      .sel_valid_i  (sel_valid_i),
      .leaf_valid_i (leaf_valid_i),
      .leaf_count_i (leaf_count_i),
      .queue_push_i (u_queue.queue_push),
      .queue_count_i(u_queue.queue_count)
  );

  // The checker counts the same cycles as the spacing assumed here
  logic same_gap;

  assign same_gap = (u_fv_crc_walk.gap_q == gap_q);

  always_comb begin
    if (rst_ni && booted_q) begin
      HelperSameGap : assert (same_gap);
    end
  end
`endif

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Visits left within the bound of the leaf being visited and of every
  // waiting leaf. Each cycle with work left takes at least one of them, and a
  // leaf brings at most as many as its spacing has taken away, so the work
  // left, the waiting leaves weighted by QueueWeight and the cycles since the
  // last leaf never sum to more than the 13 visits of the widest leaf.
`ifdef BNG_FV_WALK_SPACING
  localparam int unsigned QueueWeight = 3;
`else
  localparam int unsigned QueueWeight = 1;
`endif
  localparam int unsigned EntryW   = QUEUE_CNT_W + L * (QUEUE_BITS + SLOT_W + 1);
  localparam int unsigned BacklogW = 8;

  logic [QUEUE_CNT_W-1:0] waiting_count;
  logic [   BacklogW-1:0] backlog;
  logic                   entries_have_bits;

  assign waiting_count = u_queue.queue_count;

  always_comb begin
    backlog = '0;
    entries_have_bits = 1'b1;
    if (u_queue.head_valid_q) begin
      backlog = BacklogW'(VisitBound[leaf_bits_q]) - BacklogW'(visits_q);
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if ((i < int'(waiting_count)) &&
            ((int'(u_queue.u_queue.rd_ptr_q) + i) % QUEUE_DEPTH == j)) begin
          backlog += BacklogW'(VisitBound[u_queue.u_queue.slot_q[j][EntryW-1-:QUEUE_CNT_W]]);
          if (u_queue.u_queue.slot_q[j][EntryW-1-:QUEUE_CNT_W] == '0) begin
            entries_have_bits = 1'b0;
          end
        end
      end
    end
  end

  logic pointers_agree;
  logic head_within_bound;
  logic idle_before_first;
  logic backlog_bounded;

  assign head_within_bound = !u_queue.head_valid_q || ((leaf_bits_q != '0) &&
      (leaf_bits_q <= LEAF_INFO_W'(LEAF_INFO_MAX)) && (visits_q < VisitBound[leaf_bits_q]));
  assign pointers_agree = (int'(u_queue.u_queue.rd_ptr_q) < QUEUE_DEPTH) &&
      (int'(waiting_count) <= QUEUE_DEPTH) && (int'(u_queue.u_queue.wr_ptr_q) ==
      (int'(u_queue.u_queue.rd_ptr_q) + int'(waiting_count)) % QUEUE_DEPTH);
  assign idle_before_first = !first_leaf_q || (backlog == '0);
  assign backlog_bounded = (backlog == '0) ||
      (backlog + BacklogW'(QueueWeight * waiting_count) + BacklogW'(gap_q) <= BacklogW'(13));

  always_comb begin
    if (rst_ni && booted_q) begin
      HelperPointersAgree : assert (pointers_agree);
      HelperHeadWithinBound : assert (head_within_bound);
      HelperEntriesHaveBits : assert (entries_have_bits);
      HelperIdleBeforeFirst : assert (idle_before_first);
      HelperBacklog : assert (backlog_bounded);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

`ifdef BNG_FV_WALK_SPACING
  // The walk's spacing reaches the bounds of bng_fv_crc_walk
  logic third_waiting;
  logic widest_waiting;

  assign third_waiting  = u_queue.queue_push && (waiting_count == QUEUE_CNT_W'(2));
  assign widest_waiting = u_queue.queue_push && (leaf_count_i == LEAF_INFO_W'(5));

  always_comb begin
    if (rst_ni && booted_q) begin
      ThirdLeafWaits : cover (third_waiting);
      FiveBitLeafWaits : cover (widest_waiting);
    end
  end
`else
  // The required spacing fills the queue to its last entry
  logic queue_filled;
  logic widest_waiting;

  assign queue_filled   = u_queue.queue_full;
  assign widest_waiting = u_queue.queue_push && (leaf_count_i == LEAF_INFO_W'(QUEUE_BITS));

  always_comb begin
    if (rst_ni && booted_q) begin
      QueueFilled : cover (queue_filled);
      SixBitLeafWaits : cover (widest_waiting);
    end
  end
`endif

endmodule

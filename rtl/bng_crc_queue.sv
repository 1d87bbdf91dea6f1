// ============================================================================
// bng_crc_queue.sv : leaves and slot permutations waiting for the CRC
// ============================================================================

`include "bng_assert.svh"

module bng_crc_queue
  import bng_pkg::*;
  import bng_crc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dec_start_i,

    // Walk events
    input logic                                           sel_valid_i,
    input slot_map_t                                      sel_parent_i,
    input logic      [          L-1:0]                    sel_active_i,
    input logic                                           leaf_valid_i,
    input logic      [LEAF_INFO_W-1:0]                    leaf_count_i,
    input logic      [          L-1:0][LEAF_INFO_MAX-1:0] leaf_u_i,

    // Visit
    output logic                                       visit_o,
    output logic                                       first_o,
    output slot_map_t                                  parent_o,
    output logic      [          L-1:0]                active_o,
    output logic      [LEAF_INFO_W-1:0]                count_o,
    output logic      [          L-1:0][CRC_LANES-1:0] u_o,
    input  logic      [ LANE_CNT_W-1:0]                taken_i,
    output logic                                       idle_o,
    output logic                                       pending_o
);

  localparam int unsigned LongestGap = 2 * (L - 1);  // seven rounds of two cycles

  typedef logic [L-1:0][LEAF_INFO_MAX-1:0] leaf_bits_t;

  function automatic slot_map_t identity();
    slot_map_t map;
    for (int s = 0; s < L; s++) begin
      map[s] = SLOT_W'(s);
    end
    return map;
  endfunction

  localparam slot_map_t Identity = identity();

  // ==========================================================================
  // Broadcasts since the last leaf
  // ==========================================================================

  // Slot s of the walk holds the state of slot parent_q[s] as the CRC last
  // saw it, so a run of broadcasts is applied as one permutation.
  slot_map_t         parent_q;
  logic      [L-1:0] active_q;
  slot_map_t         parent_now;
  logic      [L-1:0] active_now;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      parent_now[s] = sel_valid_i ? parent_q[sel_parent_i[s]] : parent_q[s];
    end
    active_now = sel_valid_i ? sel_active_i : active_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_q <= Identity;
      active_q <= '0;
    end else if (dec_start_i) begin
      parent_q <= Identity;
      active_q <= L'(1);
    end else begin
      parent_q <= leaf_valid_i ? Identity : parent_now;
      active_q <= active_now;
    end
  end

  // ==========================================================================
  // Waiting leaves
  // ==========================================================================

  crc_queue_entry_t                   queue_in;
  crc_queue_entry_t                   queue_out;
  logic                               queue_push;
  logic                               queue_pop;
  logic                               queue_empty;
  logic                               queue_full;
  logic             [QUEUE_CNT_W-1:0] queue_count;

  always_comb begin
    queue_in        = '0;
    queue_in.count  = QUEUE_CNT_W'(leaf_count_i);
    queue_in.parent = parent_now;
    queue_in.active = active_now;
    for (int s = 0; s < L; s++) begin
      queue_in.u[s] = leaf_u_i[s][QUEUE_BITS-1:0];
    end
  end

  bng_fifo #(
      .Depth(QUEUE_DEPTH),
      .Width($bits(crc_queue_entry_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_data_i(queue_in),
      .pop_i      (queue_pop),
      .pop_data_o (queue_out),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // The fill level is implied by empty and full
  logic unused_count;

  assign unused_count = ^queue_count;

  // ==========================================================================
  // Leaf in progress
  // ==========================================================================

  logic                         head_valid_q;
  logic       [LEAF_INFO_W-1:0] head_count_q;
  leaf_bits_t                   head_u_q;
  logic       [          L-1:0] head_active_q;

  logic                         from_head;
  logic                         from_queue;
  logic                         from_leaf;
  leaf_bits_t                   source_u;
  logic       [LEAF_INFO_W-1:0] remaining;

  assign from_head  = head_valid_q;
  assign from_queue = !head_valid_q && !queue_empty;
  assign from_leaf  = !head_valid_q && queue_empty && leaf_valid_i;

  assign queue_push = leaf_valid_i && !from_leaf;
  assign queue_pop  = from_queue;

  always_comb begin
    if (from_head) begin
      source_u = head_u_q;
      count_o  = head_count_q;
      parent_o = Identity;
      active_o = head_active_q;
    end else if (from_queue) begin
      for (int s = 0; s < L; s++) begin
        source_u[s] = LEAF_INFO_MAX'(queue_out.u[s]);
      end
      count_o  = LEAF_INFO_W'(queue_out.count);
      parent_o = queue_out.parent;
      active_o = queue_out.active;
    end else begin
      source_u = leaf_u_i;
      count_o  = leaf_count_i;
      parent_o = parent_now;
      active_o = active_now;
    end

    for (int s = 0; s < L; s++) begin
      u_o[s] = source_u[s][CRC_LANES-1:0];
    end
  end

  assign visit_o   = from_head || from_queue || from_leaf;
  assign first_o   = from_queue || from_leaf;
  assign remaining = count_o - LEAF_INFO_W'(taken_i);
  assign idle_o    = !head_valid_q && queue_empty && !leaf_valid_i;
  assign pending_o = (parent_q != Identity);

  always_ff @(posedge clk_i) begin
    if (visit_o) begin
      head_count_q  <= remaining;
      head_active_q <= active_o;
      for (int s = 0; s < L; s++) begin
        head_u_q[s] <= source_u[s] >> taken_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (visit_o) begin
      head_valid_q <= (remaining != '0);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Leaf spacing the queue depth rests on: a leaf with b information bits
  // comes at least 2 max(1, min(7, b)) cycles after the previous one
`ifdef BNG_ASSERT_ON
  logic [LEAF_INFO_W-1:0] gap_q;
  logic [LEAF_INFO_W-1:0] gap_needed;

  always_comb begin
    if (leaf_count_i > LEAF_INFO_W'(L - 1)) begin
      gap_needed = LEAF_INFO_W'(LongestGap);
    end else if (leaf_count_i > LEAF_INFO_W'(1)) begin
      gap_needed = {leaf_count_i[LEAF_INFO_W-2:0], 1'b0};
    end else begin
      gap_needed = LEAF_INFO_W'(2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= LEAF_INFO_W'(LongestGap);
    end else if (dec_start_i) begin
      gap_q <= LEAF_INFO_W'(LongestGap);
    end else if (leaf_valid_i) begin
      gap_q <= LEAF_INFO_W'(1);
    end else if (gap_q < LEAF_INFO_W'(LongestGap)) begin
      gap_q <= gap_q + 1'b1;
    end
  end
`endif

  `BNG_ASSERT_KNOWN(LeafValidKnown, leaf_valid_i)
  `BNG_ASSERT_KNOWN(SelValidKnown, sel_valid_i)
  `BNG_ASSERT(LeafHasBits, leaf_valid_i |-> leaf_count_i != '0)
  `BNG_ASSERT(LeafCountInRange, leaf_valid_i |-> leaf_count_i <= LEAF_INFO_W'(LEAF_INFO_MAX))
  `BNG_ASSERT(LeafSpacing, leaf_valid_i |-> gap_q >= gap_needed)
  `BNG_ASSERT(QueueNeverFull, queue_push |-> !queue_full)
  `BNG_ASSERT(WaitingLeafFits, queue_push |-> leaf_count_i <= LEAF_INFO_W'(QUEUE_BITS))
  `BNG_ASSERT(VisitTakesBits, visit_o |-> taken_i != '0 && LEAF_INFO_W'(taken_i) <= count_o)
  `BNG_ASSERT(StartWhenIdle, dec_start_i |-> idle_o)

endmodule

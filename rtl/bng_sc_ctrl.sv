// ============================================================================
// bng_sc_ctrl.sv : SC tree walk and decode handshake
// ============================================================================

`include "bng_assert.svh"

module bng_sc_ctrl
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW  = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned HeapW   = LOG_N_MAX + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         dec_ready_i,
    output logic                         dec_start_o,
    input  logic        [   LOG_N_W-1:0] n_log2_i,
    input  node_label_e [TREE_NODES-1:0] labels_i,
    output logic                         dec_end_o,
    output logic                         early_o,
    input  logic                         final_wait_i,
    output logic                         busy_o,
    output logic        [   LOG_N_W-1:0] n_log2_o,
    output logic                         step_valid_o,
    output logic                         step_right_o,
    output logic                         step_root_o,
    output logic        [   LOG_N_W-1:0] step_stage_o,
    output logic        [    ChunkW-1:0] step_chunk_o,
    output logic                         step_first_o,
    output logic                         step_last_o,
    output logic                         step_leaf_o,
    output node_label_e                  step_label_o,
    output logic        [   LOG_N_W-1:0] leaf_level_o,
    output logic                         leaf_final_o,
    input  logic                         leaf_ready_i,
    input  logic                         leaf_idle_i,
    input  logic                         sel_valid_i,
    input  logic                         flag_valid_i,
    input  logic                         all_flagged_i
);

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StWaitSel,
    StWaitFlag,
    StDrain,
    StEnd
  } state_e;

  // Leaf set. A node outside it is split.
  function automatic logic is_leaf(node_label_e label, logic [LOG_N_W-1:0] size_log);
    return (label == LABEL_RATE0) || (size_log == '0);
  endfunction

  // Nodes are numbered from 1 at the root, so node g has the children 2g and
  // 2g + 1 and the label labels_i[g - 1]. Number 0 is not a node.
  node_label_e [2**HeapW-1:0] labels;

  assign labels = {labels_i, LABEL_GENERIC};

  state_e state_q;
  state_e state_d;
  logic [LOG_N_W-1:0] n_q;
  logic early_q;
  logic early_d;
  logic final_q;
  logic final_d;

  // Step in progress: parent of size 2^stage_q, child node_q
  logic right_q;
  logic root_q;
  logic [LOG_N_W-1:0] stage_q;
  logic [ChunkW-1:0] chunk_q;
  logic [HeapW-1:0] node_q;
  logic leaf_q;
  node_label_e label_q;

  // ==========================================================================
  // Walk arithmetic
  // ==========================================================================

  logic [LOG_N_W-1:0] child_log;
  logic [ChunkW-1:0] chunk_last;
  logic last_chunk;
  logic [HeapW:0] node_after;
  logic [LOG_N_W-1:0] climb;
  logic [HeapW-1:0] sibling;
  logic walk_done;
  logic [LOG_N_W-1:0] level;

  assign child_log = stage_q - 1'b1;
  assign chunk_last = (int'(child_log) > ElemLog) ? ChunkW'((1 << (int'(child_log) - ElemLog)) - 1) : '0;
  assign last_chunk = (chunk_q == chunk_last);

  // After a leaf the walk climbs past every right child, which are the
  // trailing ones of node_q, and goes to the right sibling of the first left
  // child. Climbing to the root ends the walk.
  assign node_after = {1'b0, node_q} + 1'b1;

  always_comb begin
    climb = LOG_N_W'(HeapW);
    for (int i = HeapW - 1; i >= 0; i--) begin
      if (node_after[i]) begin
        climb = LOG_N_W'(i);
      end
    end
  end

  assign sibling   = HeapW'(node_after >> climb);
  assign walk_done = (sibling == HeapW'(1));
  assign level     = child_log + climb;

  // ==========================================================================
  // Next step
  // ==========================================================================

  logic next_right;
  logic [LOG_N_W-1:0] next_stage;
  logic [HeapW-1:0] next_node;
  logic [LOG_N_W-1:0] next_child_log;
  node_label_e next_label;

  // Descend into a split child, or go to the right sibling after a leaf
  always_comb begin
    if (state_q == StIdle) begin
      next_right     = 1'b0;
      next_stage     = n_log2_i;
      next_node      = HeapW'(2);
      next_child_log = n_log2_i - 1'b1;
    end else if (!leaf_q) begin
      next_right     = 1'b0;
      next_stage     = child_log;
      next_node      = {node_q[HeapW-2:0], 1'b0};
      next_child_log = child_log - 1'b1;
    end else begin
      next_right     = 1'b1;
      next_stage     = level + 1'b1;
      next_node      = sibling;
      next_child_log = level;
    end
    next_label = labels[next_node];
  end

  // ==========================================================================
  // State machine
  // ==========================================================================

  logic kill;
  logic issue;
  logic load_next;
  logic leaf_selects;

  assign kill = flag_valid_i && all_flagged_i;
  assign leaf_selects = leaf_q && (label_q != LABEL_RATE0);
  assign issue = (state_q == StRun) && !kill && !(leaf_q && (chunk_q == '0) && !leaf_ready_i);

  always_comb begin
    state_d   = state_q;
    early_d   = early_q;
    final_d   = final_q;
    load_next = 1'b0;

    case (state_q)
      StIdle: begin
        if (dec_ready_i) begin
          state_d   = StRun;
          early_d   = 1'b0;
          final_d   = 1'b0;
          load_next = 1'b1;
        end
      end

      StRun: begin
        if (kill) begin
          state_d = StEnd;
          early_d = 1'b1;
        end else if (issue && last_chunk) begin
          if (leaf_selects) begin
            state_d = StWaitSel;
            final_d = walk_done;
          end else if (leaf_q && walk_done) begin
            state_d = StDrain;
          end
          load_next = !(leaf_q && walk_done);
        end
      end

      StWaitSel: begin
        if (sel_valid_i) begin
          state_d = final_q ? StWaitFlag : StRun;
        end
      end

      StWaitFlag: begin
        if (flag_valid_i) begin
          state_d = StEnd;
          early_d = all_flagged_i;
        end
      end

      StDrain: begin
        if (kill) begin
          state_d = StEnd;
          early_d = 1'b1;
        end else if (leaf_idle_i) begin
          state_d = StEnd;
        end
      end

      StEnd: begin
        if (!final_wait_i) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      early_q <= 1'b0;
      final_q <= 1'b0;
      n_q     <= '0;
      right_q <= 1'b0;
      root_q  <= 1'b0;
      stage_q <= '0;
      chunk_q <= '0;
      node_q  <= '0;
      leaf_q  <= 1'b0;
      label_q <= LABEL_GENERIC;
    end else begin
      state_q <= state_d;
      early_q <= early_d;
      final_q <= final_d;

      if (state_q == StIdle && dec_ready_i) begin
        n_q <= n_log2_i;
      end

      if (load_next) begin
        right_q <= next_right;
        root_q  <= (next_stage == ((state_q == StIdle) ? n_log2_i : n_q));
        stage_q <= next_stage;
        chunk_q <= '0;
        node_q  <= next_node;
        leaf_q  <= is_leaf(next_label, next_child_log);
        label_q <= next_label;
      end else if (issue) begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign dec_start_o  = (state_q == StIdle) && dec_ready_i;
  assign dec_end_o    = (state_q == StEnd);
  assign early_o      = early_q;
  assign busy_o       = (state_q != StIdle);
  assign n_log2_o     = n_q;

  assign step_valid_o = issue;
  assign step_right_o = right_q;
  assign step_root_o  = root_q;
  assign step_stage_o = stage_q;
  assign step_chunk_o = chunk_q;
  assign step_first_o = (chunk_q == '0);
  assign step_last_o  = last_chunk;
  assign step_leaf_o  = leaf_q;
  assign step_label_o = label_q;
  assign leaf_level_o = level;
  assign leaf_final_o = walk_done;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(RootNotLeaf, dec_start_o |-> !is_leaf(labels[1], n_log2_i))
  `BNG_ASSERT(CodeSizeInRange,
              dec_start_o |-> (int'(n_log2_i) >= LOG_N_MIN) && (int'(n_log2_i) <= LOG_N_MAX))
  `BNG_ASSERT(SelectOnlyWhenWaiting, sel_valid_i |-> (state_q == StWaitSel))
  `BNG_ASSERT(FlagOnlyAfterSelect, flag_valid_i |-> $past(sel_valid_i))
  `BNG_ASSERT(EndHeldUntilLatched, (dec_end_o && final_wait_i) |=> dec_end_o && $stable(early_o))
  `BNG_ASSERT(NothingPendingAtKill, kill |-> leaf_idle_i)
  `BNG_ASSERT(SingleBitLeafSize, (issue && leaf_selects) |-> (child_log == '0))
  `BNG_ASSERT(NodeAtChildDepth, (state_q == StRun) |-> ((node_q >> (n_q - child_log)) == HeapW'(1)))
  `BNG_ASSERT_KNOWN(StateKnown, state_q)

endmodule

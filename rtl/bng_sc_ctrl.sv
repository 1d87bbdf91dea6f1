// ============================================================================
// bng_sc_ctrl.sv : SC tree walk and decode handshake
// ============================================================================

`include "bng_assert.svh"

module bng_sc_ctrl
  import bng_pkg::*;
#(
    localparam int unsigned ElemLog = $clog2(LANE_ELEMS),
    localparam int unsigned ChunkW  = LOG_N_MAX - 1 - ElemLog,
    localparam int unsigned HeapW   = LOG_N_MAX + 1,
    localparam int unsigned InnerW  = LOG_N_MAX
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
    output leaf_kind_e                   step_kind_o,
    output logic        [   LOG_N_W-1:0] leaf_level_o,
    output logic                         leaf_final_o,
    input  logic                         leaf_ready_i,
    input  logic                         leaf_idle_i,
    input  logic                         leaf_done_i,
    input  logic                         leaf_valid_i,
    output logic                         leaf_stop_o,
    input  logic                         flag_valid_i,
    input  logic                         all_flagged_i
);

  // Leaf set. A node outside it is split.
  function automatic logic is_leaf(node_label_e label, logic [LOG_N_W-1:0] size_log);
    case (label)
      LABEL_RATE0, LABEL_REP: return 1'b1;
      LABEL_RATE1, LABEL_SPC: return int'(size_log) <= LEAF_LOG_MAX;
      default:                return size_log == '0;
    endcase
  endfunction

  function automatic leaf_kind_e leaf_kind(node_label_e label, logic [LOG_N_W-1:0] size_log);
    if (label == LABEL_RATE0) begin
      return LEAF_RATE0;
    end else if (size_log == '0) begin
      return LEAF_BIT;
    end else if (label == LABEL_REP) begin
      return LEAF_REP;
    end else if (label == LABEL_RATE1) begin
      return LEAF_RATE1;
    end
    return LEAF_SPC;
  endfunction

  sc_ctrl_state_e state_q;
  sc_ctrl_state_e state_d;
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
  leaf_kind_e kind_q;

  // ==========================================================================
  // Label lookahead
  // ==========================================================================

  // Nodes are numbered from 1 at the root, so node g has the children 2g and
  // 2g + 1. A descent reads the labels of both children of node_q straight
  // from its register, and keeps the right child's label in sibling_q at
  // the child's size. A climb then takes the sibling label from that small
  // table, which keeps the climb arithmetic off the wide label multiplexer.
  node_label_e [2**InnerW-1:0] left_labels;
  node_label_e [2**InnerW-1:0] right_labels;

  assign left_labels[0]  = LABEL_GENERIC;
  assign right_labels[0] = LABEL_GENERIC;

  for (genvar g = 1; g < 2 ** InnerW; g++) begin : gen_children
    assign left_labels[g]  = labels_i[2*g-1];
    assign right_labels[g] = labels_i[2*g];
  end

  logic [InnerW-1:0] parent_node;
  node_label_e left_label;
  node_label_e right_label;
  node_label_e [LOG_N_MAX-1:0] sibling_q;

  assign parent_node = (state_q == SC_CTRL_IDLE) ? InnerW'(1) : node_q[InnerW-1:0];
  assign left_label  = left_labels[parent_node];
  assign right_label = right_labels[parent_node];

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

  // The table has no entry at the root's size, which a climb to the root reads
  node_label_e sibling_label;

  always_comb begin
    sibling_label = LABEL_GENERIC;
    for (int unsigned s = 0; s < LOG_N_MAX; s++) begin
      if (int'(level) == s) begin
        sibling_label = sibling_q[s];
      end
    end
  end

  // Descend into a split child, or go to the right sibling after a leaf
  always_comb begin
    if (state_q == SC_CTRL_IDLE) begin
      next_right     = 1'b0;
      next_stage     = n_log2_i;
      next_node      = HeapW'(2);
      next_child_log = n_log2_i - 1'b1;
      next_label     = left_label;
    end else if (!leaf_q) begin
      next_right     = 1'b0;
      next_stage     = child_log;
      next_node      = {node_q[HeapW-2:0], 1'b0};
      next_child_log = child_log - 1'b1;
      next_label     = left_label;
    end else begin
      next_right     = 1'b1;
      next_stage     = level + 1'b1;
      next_node      = sibling;
      next_child_log = level;
      next_label     = sibling_label;
    end
  end

  // ==========================================================================
  // State machine
  // ==========================================================================

  // Leaves whose CRC answer is still due. The answer to the last leaf decides
  // whether a decode that reached its end terminated early.
  localparam int unsigned DueW = 4;

  logic [DueW-1:0] due_q;
  logic last_answer;

  assign last_answer = flag_valid_i && (due_q == DueW'(1)) && !leaf_valid_i;

  // Every path flagged. A node whose chunks have begun still issues the rest,
  // so that a REP or RATE0 leaf cut short never leaves its sums waiting.
  logic kill;
  logic stopping;
  logic issue;
  logic load_next;

  assign kill = flag_valid_i && all_flagged_i;
  assign stopping = (kill || early_q) && (chunk_q == '0);
  assign issue = (state_q == SC_CTRL_RUN) && !stopping && !(leaf_q && (chunk_q == '0) && !leaf_ready_i);

  always_comb begin
    state_d   = state_q;
    early_d   = early_q;
    final_d   = final_q;
    load_next = 1'b0;

    case (state_q)
      SC_CTRL_IDLE: begin
        if (dec_ready_i) begin
          state_d   = SC_CTRL_RUN;
          early_d   = 1'b0;
          final_d   = 1'b0;
          load_next = 1'b1;
        end
      end

      SC_CTRL_RUN: begin
        if (kill) begin
          early_d = 1'b1;
        end
        if (stopping) begin
          state_d = SC_CTRL_STOP;
        end else if (issue && last_chunk) begin
          if (leaf_q && (kind_q != LEAF_RATE0)) begin
            state_d = SC_CTRL_WAIT_LEAF;
            final_d = walk_done;
          end else if (leaf_q && walk_done) begin
            state_d = SC_CTRL_DRAIN;
          end
          load_next = !(leaf_q && walk_done);
        end
      end

      SC_CTRL_WAIT_LEAF: begin
        if (kill || early_q) begin
          state_d = SC_CTRL_STOP;
          early_d = 1'b1;
        end else if (leaf_done_i) begin
          state_d = final_q ? SC_CTRL_WAIT_FLAG : SC_CTRL_RUN;
        end
      end

      SC_CTRL_WAIT_FLAG: begin
        if (kill) begin
          state_d = SC_CTRL_END;
          early_d = 1'b1;
        end else if (last_answer) begin
          state_d = SC_CTRL_END;
        end
      end

      SC_CTRL_DRAIN: begin
        if (kill) begin
          state_d = SC_CTRL_STOP;
          early_d = 1'b1;
        end else if (leaf_idle_i && (due_q == '0)) begin
          state_d = SC_CTRL_END;
        end
      end

      SC_CTRL_STOP: begin
        if (leaf_idle_i) begin
          state_d = SC_CTRL_END;
        end
      end

      SC_CTRL_END: begin
        if (!final_wait_i) begin
          state_d = SC_CTRL_IDLE;
        end
      end

      default: begin
        state_d = SC_CTRL_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SC_CTRL_IDLE;
      early_q   <= 1'b0;
      final_q   <= 1'b0;
      due_q     <= '0;
      n_q       <= '0;
      right_q   <= 1'b0;
      root_q    <= 1'b0;
      stage_q   <= '0;
      chunk_q   <= '0;
      node_q    <= '0;
      leaf_q    <= 1'b0;
      kind_q    <= LEAF_RATE0;
      sibling_q <= '{default: LABEL_GENERIC};
    end else begin
      state_q <= state_d;
      early_q <= early_d;
      final_q <= final_d;

      if (dec_start_o) begin
        due_q <= '0;
      end else if (leaf_valid_i && !flag_valid_i) begin
        due_q <= due_q + 1'b1;
      end else if (!leaf_valid_i && flag_valid_i) begin
        due_q <= due_q - 1'b1;
      end

      if (state_q == SC_CTRL_IDLE && dec_ready_i) begin
        n_q <= n_log2_i;
      end

      if (load_next) begin
        right_q <= next_right;
        root_q  <= (next_stage == ((state_q == SC_CTRL_IDLE) ? n_log2_i : n_q));
        stage_q <= next_stage;
        chunk_q <= '0;
        node_q  <= next_node;
        leaf_q  <= is_leaf(next_label, next_child_log);
        kind_q  <= leaf_kind(next_label, next_child_log);
        if (!next_right) begin
          sibling_q[next_child_log] <= right_label;
        end
      end else if (issue) begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign dec_start_o  = (state_q == SC_CTRL_IDLE) && dec_ready_i;
  assign dec_end_o    = (state_q == SC_CTRL_END);
  assign early_o      = early_q;
  assign busy_o       = (state_q != SC_CTRL_IDLE);
  assign n_log2_o     = n_q;

  assign leaf_stop_o  = (kill || early_q) && (state_q != SC_CTRL_IDLE);
  assign step_valid_o = issue;
  assign step_right_o = right_q;
  assign step_root_o  = root_q;
  assign step_stage_o = stage_q;
  assign step_chunk_o = chunk_q;
  assign step_first_o = (chunk_q == '0);
  assign step_last_o  = last_chunk;
  assign step_leaf_o  = leaf_q;
  assign step_kind_o  = kind_q;
  assign leaf_level_o = level;
  assign leaf_final_o = walk_done;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  node_label_e [2**HeapW-1:0] labels;

  assign labels = {labels_i, LABEL_GENERIC};

  `BNG_ASSERT(RootNotLeaf, dec_start_o |-> !is_leaf(labels[1], n_log2_i))
  `BNG_ASSERT(CodeSizeInRange,
              dec_start_o |-> (int'(n_log2_i) >= LOG_N_MIN) && (int'(n_log2_i) <= LOG_N_MAX))
  `BNG_ASSERT(DoneOnlyWhenWaiting,
              leaf_done_i |-> (state_q inside {SC_CTRL_WAIT_LEAF, SC_CTRL_STOP}))
  `BNG_ASSERT(AnswerWasDue, flag_valid_i |-> (due_q != '0) || leaf_valid_i)
  `BNG_ASSERT(DueBounded, due_q != '1)
  `BNG_ASSERT(EndHeldUntilLatched, (dec_end_o && final_wait_i) |=> dec_end_o && $stable(early_o))
  `BNG_ASSERT(LabelFromLookahead, load_next |-> (next_label == labels[next_node]))
  `BNG_ASSERT(KindMatchesLabel, (state_q == SC_CTRL_RUN) |-> (leaf_q == is_leaf(labels[node_q],
                                                                                child_log)))
  `BNG_ASSERT(
      FlipLeafFits,
      (issue && leaf_q && (kind_q inside {LEAF_RATE1, LEAF_SPC})) |-> (int'(child_log) <= LEAF_LOG_MAX) && (child_log != '0))
  `BNG_ASSERT(NodeAtChildDepth,
              (state_q == SC_CTRL_RUN) |-> ((node_q >> (n_q - child_log)) == HeapW'(1)))
  `BNG_ASSERT_KNOWN(StateKnown, state_q)

endmodule

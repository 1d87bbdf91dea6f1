// ============================================================================
// bng_chanbuf_setup.sv : frozen masks and node labels of both buffers
// ============================================================================

`include "bng_assert.svh"

module bng_chanbuf_setup
  import bng_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         load_done_i,
    input  logic                         load_buf_i,
    input  logic        [     N_MAX-1:0] frozen_i,
    input  logic                         label_start_i,
    input  logic                         label_buf_i,
    input  logic        [   LOG_N_W-1:0] label_n_log2_i,
    output logic                         label_done_o,
    input  logic                         dec_buf_i,
    output logic        [     N_MAX-1:0] dec_frozen_o,
    output node_label_e [TREE_NODES-1:0] dec_labels_o
);

  logic        [     N_MAX-1:0] frozen_q  [NUM_BUFS];
  node_label_e [TREE_NODES-1:0] labels_q  [NUM_BUFS];

  node_label_e [TREE_NODES-1:0] label_out;

  // ==========================================================================
  // Frozen masks and labels
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (load_done_i) begin
      frozen_q[load_buf_i] <= frozen_i;
    end

    if (label_done_o) begin
      labels_q[label_buf_i] <= label_out;
    end
  end

  // ==========================================================================
  // Node labels, one labeler per core
  // ==========================================================================

  // The labeler reads the stored mask, which holds still until the buffer is
  // released, so its inputs stay stable from start to done.
  bng_sc_label u_label (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (label_start_i),
      .n_log2_i(label_n_log2_i),
      .frozen_i(frozen_q[label_buf_i]),
      .done_o  (label_done_o),
      .labels_o(label_out)
  );

  // ==========================================================================
  // Decode view
  // ==========================================================================

  assign dec_frozen_o = frozen_q[dec_buf_i];
  assign dec_labels_o = labels_q[dec_buf_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(LoadDoneKnown, load_done_i)
  `BNG_ASSERT_KNOWN(DecBufferKnown, dec_buf_i)
  `BNG_ASSERT(LoadBufferKnown, load_done_i |-> !$isunknown(load_buf_i))
  `BNG_ASSERT(LabelBufferKnown, label_start_i |-> !$isunknown(label_buf_i))
  `BNG_ASSERT(LabelBufferHeld, label_done_o |-> $stable(label_buf_i))
  `BNG_ASSERT(NoMaskWriteWhileLabeling,
              label_start_i |-> !(load_done_i && load_buf_i == label_buf_i))

endmodule

// ============================================================================
// bng_sc_label.sv : node labels of the decoding tree
// ============================================================================

`include "bng_assert.svh"

module bng_sc_label
  import bng_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic        [   LOG_N_W-1:0] n_log2_i,
    input  logic        [     N_MAX-1:0] frozen_i,
    output logic                         done_o,
    output node_label_e [TREE_NODES-1:0] labels_o
);

  // ==========================================================================
  // Node properties, bottom-up
  // ==========================================================================

  // Level s holds the nodes of size 2^s over positions 0 to N_MAX-1. The four
  // properties are kept apart because a size-2 node (frozen, information) is
  // both REP and SPC, and its parent may need either one.
  for (genvar s = 0; s <= LOG_N_MAX; s++) begin : gen_level
    localparam int unsigned Nodes = N_MAX >> s;

    logic [Nodes-1:0] rate0;
    logic [Nodes-1:0] rate1;
    logic [Nodes-1:0] rep;
    logic [Nodes-1:0] spc;

    if (s == 0) begin : gen_bits
      assign rate0 = frozen_i;
      assign rate1 = ~frozen_i;
      assign rep   = ~frozen_i;
      assign spc   = frozen_i;
    end else begin : gen_merge
      for (genvar b = 0; b < Nodes; b++) begin : gen_node
        assign rate0[b] = gen_level[s-1].rate0[2*b] & gen_level[s-1].rate0[2*b+1];
        assign rate1[b] = gen_level[s-1].rate1[2*b] & gen_level[s-1].rate1[2*b+1];
        assign rep[b]   = gen_level[s-1].rate0[2*b] & gen_level[s-1].rep[2*b+1];
        assign spc[b]   = gen_level[s-1].spc[2*b] & gen_level[s-1].rate1[2*b+1];
      end
    end

    node_label_e [Nodes-1:0] label;

    always_comb begin
      for (int b = 0; b < Nodes; b++) begin
        if (rate0[b]) begin
          label[b] = LABEL_RATE0;
        end else if (rate1[b]) begin
          label[b] = LABEL_RATE1;
        end else if (rep[b]) begin
          label[b] = LABEL_REP;
        end else if (spc[b]) begin
          label[b] = LABEL_SPC;
        end else begin
          label[b] = LABEL_GENERIC;
        end
      end
    end
  end

  // ==========================================================================
  // Heap order of the job's own tree
  // ==========================================================================

  // Node (d, j) of a code of length 2^n sits at heap index 2^d - 1 + j and
  // is the level n - d node j. Heap indices at depths below n are unused and
  // read as GENERIC.
  for (genvar d = 0; d <= LOG_N_MAX; d++) begin : gen_depth
    for (genvar j = 0; j < (1 << d); j++) begin : gen_heap
      localparam int unsigned Heap = (1 << d) - 1 + j;

      node_label_e [LOG_N_MAX:LOG_N_MIN] by_length;

      for (genvar n = LOG_N_MIN; n <= LOG_N_MAX; n++) begin : gen_length
        if (n >= d) begin : gen_used
          assign by_length[n] = gen_level[n-d].label[j];
        end else begin : gen_unused
          assign by_length[n] = LABEL_GENERIC;
        end
      end

      always_comb begin
        labels_o[Heap] = LABEL_GENERIC;
        for (int n = LOG_N_MIN; n <= LOG_N_MAX; n++) begin
          if (int'(n_log2_i) == n) begin
            labels_o[Heap] = by_length[n];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= start_i;
    end
  end

  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(StartKnown, start_i)
  `BNG_ASSERT(CodeLengthInRange,
              start_i |-> (n_log2_i >= LOG_N_W'(LOG_N_MIN) && n_log2_i <= LOG_N_W'(LOG_N_MAX)))
  `BNG_ASSERT(InputsHeld, done_o |-> $stable({n_log2_i, frozen_i}))

endmodule

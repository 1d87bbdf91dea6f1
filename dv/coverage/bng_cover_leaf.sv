// ============================================================================
// bng_cover_leaf.sv : leaf kind cover points of the tree walk
// ============================================================================

module bng_cover_leaf
  import bng_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         step_valid_i,
    input logic                         step_first_i,
    input logic                         step_leaf_i,
    input leaf_kind_e                   step_kind_i,
    input logic                         leaf_valid_i,
    input logic                         leaf_last_i,
    input logic       [LEAF_INFO_W-1:0] leaf_count_i
);

  logic leaf_start;

  assign leaf_start = step_valid_i && step_leaf_i && step_first_i;

  LeafRate0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaf_start && step_kind_i == LEAF_RATE0);

  LeafBit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaf_start && step_kind_i == LEAF_BIT);

  LeafRep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaf_start && step_kind_i == LEAF_REP);

  LeafRate1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaf_start && step_kind_i == LEAF_RATE1);

  LeafSpc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaf_start && step_kind_i == LEAF_SPC);

  // The input-bit interleaver decides the last CRC bit last, so the last
  // leaf of a decode always carries it
  LastCrcBitInWideLeaf :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    leaf_valid_i && leaf_last_i && leaf_count_i > LEAF_INFO_W'(1));

endmodule

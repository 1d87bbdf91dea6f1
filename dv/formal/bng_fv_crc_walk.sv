// ============================================================================
// bng_fv_crc_walk.sv : leaf spacing of the walk and CRC queue margin
// ============================================================================

`include "bng_fv.svh"

// A leaf with b information bits comes at least 2 max(1, min(7, b)) + 2
// cycles after the previous leaf or the decode start. At that spacing at most
// WaitingMax leaves wait in the CRC queue, each of at most WaitingBitsMax bits.
// The spacing rests on the rounds: a leaf of b bits ends with its
// max(1, min(7, b))-th broadcast, and the k-th broadcast since the previous
// leaf or the decode start comes at least 2k + 2 cycles after it. CheckRounds
// is cleared where the broadcasts are not those of the walk.
module bng_fv_crc_walk
  import bng_pkg::*;
  import bng_crc_pkg::*;
#(
    parameter  int unsigned WaitingMax     = 3,
    parameter  int unsigned WaitingBitsMax = 5,
    parameter  bit          CheckRounds    = 1'b1,
    localparam int unsigned CountW         = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   dec_start_i,
    input logic                   sel_valid_i,
    input logic                   leaf_valid_i,
    input logic [LEAF_INFO_W-1:0] leaf_count_i,
    input logic                   queue_push_i,
    input logic [     CountW-1:0] queue_count_i
);

  localparam int unsigned GapW   = 5;
  localparam int unsigned Rounds = L - 1;
  localparam int unsigned RoundW = 3;

  `BNG_FV_START_IN_RESET

  // ==========================================================================
  // Cycles since the previous leaf or the decode start
  // ==========================================================================

  logic [  GapW-1:0] gap_q;
  logic [RoundW-1:0] rounds_q;
  logic [RoundW-1:0] rounds_needed;
  logic [  GapW-1:0] gap_needed;
  logic [  GapW-1:0] round_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q    <= '1;
      rounds_q <= '0;
    end else if (dec_start_i || leaf_valid_i) begin
      gap_q    <= GapW'(1);
      rounds_q <= '0;
    end else begin
      if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      if (sel_valid_i && (rounds_q != '1)) begin
        rounds_q <= rounds_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (leaf_count_i >= LEAF_INFO_W'(Rounds)) begin
      rounds_needed = RoundW'(Rounds);
    end else if (leaf_count_i > LEAF_INFO_W'(1)) begin
      rounds_needed = RoundW'(leaf_count_i);
    end else begin
      rounds_needed = RoundW'(1);
    end
    gap_needed = GapW'(2 * rounds_needed + 2);
    round_gap  = GapW'(2 * rounds_q + 4);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  HelperRoundSpacing :
  assert property (@(posedge clk_i) !rst_ni || !CheckRounds || !sel_valid_i || gap_q >= round_gap);
  HelperLeafRounds :
  assert property (@(posedge clk_i) !rst_ni || !CheckRounds || !leaf_valid_i ||
                   (sel_valid_i && ({1'b0, rounds_q} + 1'b1 >= {1'b0, rounds_needed})));
  WalkSpacing :
  assert property (@(posedge clk_i) !rst_ni || !leaf_valid_i || gap_q >= gap_needed);
  WaitingLeaves :
  assert property (@(posedge clk_i) !rst_ni || !queue_push_i ||
                   queue_count_i < CountW'(WaitingMax));
  WaitingLeafBits :
  assert property (@(posedge clk_i) !rst_ni || !queue_push_i ||
                   leaf_count_i <= LEAF_INFO_W'(WaitingBitsMax));
`else
  HelperRoundSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   CheckRounds && sel_valid_i |-> gap_q >= round_gap)
  else $error("%m: HelperRoundSpacing failed");
  HelperLeafRounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   CheckRounds && leaf_valid_i |->
                   sel_valid_i && ({1'b0, rounds_q} + 1'b1 >= {1'b0, rounds_needed}))
  else $error("%m: HelperLeafRounds failed");
  WalkSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_valid_i |-> gap_q >= gap_needed)
  else $error("%m: WalkSpacing failed");
  WaitingLeaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_push_i |-> queue_count_i < CountW'(WaitingMax))
  else $error("%m: WaitingLeaves failed");
  WaitingLeafBits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_push_i |-> leaf_count_i <= LEAF_INFO_W'(WaitingBitsMax))
  else $error("%m: WaitingLeafBits failed");
`endif

endmodule

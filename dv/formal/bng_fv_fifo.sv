// ============================================================================
// bng_fv_fifo.sv : FIFO order, loss and duplication checker
// ============================================================================

`include "bng_fv.svh"

// One push, chosen freely, is followed to its pop. The entries ahead of it are
// counted down, so it must leave exactly when they have left, with its data.
module bng_fv_fifo #(
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned Width      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input logic [     Width-1:0] push_data_i,
    input logic                  pop_i,
    input logic [     Width-1:0] pop_data_o,
    input logic                  empty_o,
    input logic                  full_o,
    input logic [CountWidth-1:0] count_o
);

  `BNG_FV_START_IN_RESET
  `BNG_FV_CHOICE(follow, 1)

  // ==========================================================================
  // Reference count and followed entry
  // ==========================================================================

  logic [CountWidth-1:0] count_q;
  logic                  following_q;
  logic [     Width-1:0] followed_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  start_follow;
  logic                  followed_pop;

  assign start_follow = push_i && !following_q && follow[0];
  assign followed_pop = pop_i && following_q && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      following_q <= 1'b0;
      followed_q  <= '0;
      ahead_q     <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);

      if (start_follow) begin
        following_q <= 1'b1;
        followed_q  <= push_data_i;
        ahead_q     <= count_q - CountWidth'(pop_i);
      end else if (followed_pop) begin
        following_q <= 1'b0;
      end else if (following_q && pop_i) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

`ifdef BNG_FORMAL
  NoPushWhenFull :
  assume property (@(posedge clk_i) !rst_ni || !push_i || !full_o);
  NoPopWhenEmpty :
  assume property (@(posedge clk_i) !rst_ni || !pop_i || !empty_o);
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  CountExact :
  assert property (@(posedge clk_i) !rst_ni || count_o == count_q);
  EmptyExact :
  assert property (@(posedge clk_i) !rst_ni || empty_o == (count_q == '0));
  FullExact :
  assert property (@(posedge clk_i) !rst_ni || full_o == (count_q == CountWidth'(Depth)));
  FollowedInside :
  assert property (@(posedge clk_i) !rst_ni || !following_q || ahead_q < count_q);
  FollowedLeavesInOrder :
  assert property (@(posedge clk_i) !rst_ni || !followed_pop || pop_data_o == followed_q);
`else
  CountExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == count_q)
  else $error("%m: CountExact failed");
  EmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_q == '0))
  else $error("%m: EmptyExact failed");
  FullExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (count_q == CountWidth'(Depth)))
  else $error("%m: FullExact failed");
  FollowedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) following_q |-> ahead_q < count_q)
  else $error("%m: FollowedInside failed");
  FollowedLeavesInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) followed_pop |-> pop_data_o == followed_q)
  else $error("%m: FollowedLeavesInOrder failed");
`endif

endmodule

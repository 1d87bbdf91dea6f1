// ============================================================================
// bng_fv_ingress_own.sv : no fill into an owned CCE store buffer
// ============================================================================

`include "bng_fv.svh"

// The store write of every accepted beat must find its buffer unowned, a
// buffer is never owned while it fills, and a first beat waits while its
// buffer is owned or holds an unsearched fill.
module bng_fv_ingress_own
  import bng_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              s_axis_tvalid_i,
    input logic                              s_axis_tready_o,
    input logic [WORD_LLRS*STREAM_LLR_W-1:0] s_axis_tdata_i,
    input logic [             WORD_LLRS-1:0] s_axis_tkeep_i,
    input logic                              s_axis_tlast_i,
    input logic [                       1:0] s_axis_tuser_i,
    input logic [              NUM_BUFS-1:0] owned_i,
    input logic [              NUM_BUFS-1:0] valid_o,
    input logic [              NUM_BUFS-1:0] filling_o,

    // Store write stage
    input logic wr_valid_q,
    input logic wr_buffer_q
);

  localparam int unsigned BeatW = WORD_LLRS * STREAM_LLR_W + WORD_LLRS + 1 + 2;

  `BNG_FV_START_IN_RESET

  logic             first_accepted;
  logic             first_buffer;
  logic [BeatW-1:0] beat;

  assign first_accepted = s_axis_tvalid_i && s_axis_tready_o && s_axis_tuser_i[0];
  assign first_buffer   = s_axis_tuser_i[1];
  assign beat           = {s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i};

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The source holds TVALID and the beat until TREADY
`ifdef BNG_FORMAL
  logic             stalled_q;
  logic [BeatW-1:0] stalled_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q      <= 1'b0;
      stalled_beat_q <= '0;
    end else begin
      stalled_q      <= s_axis_tvalid_i && !s_axis_tready_o;
      stalled_beat_q <= beat;
    end
  end

  StreamHeld :
  assume property (@(posedge clk_i) !rst_ni || !stalled_q ||
                   (s_axis_tvalid_i && beat == stalled_beat_q));
`else
  StreamHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s_axis_tvalid_i && !s_axis_tready_o) |=> (s_axis_tvalid_i && $stable(
      beat
  )))
  else $error("%m: StreamHeld failed");
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef BNG_FORMAL
  StoreNotWrittenWhileOwned :
  assert property (@(posedge clk_i) !rst_ni || !wr_valid_q || !owned_i[wr_buffer_q]);
  FillNeverOwned :
  assert property (@(posedge clk_i) !rst_ni || (filling_o & owned_i) == '0);
  FirstBeatWaits :
  assert property (@(posedge clk_i) !rst_ni || !first_accepted ||
                   (!owned_i[first_buffer] && !valid_o[first_buffer]));
`else
  StoreNotWrittenWhileOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q |-> !owned_i[wr_buffer_q])
  else $error("%m: StoreNotWrittenWhileOwned failed");
  FillNeverOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (filling_o & owned_i) == '0)
  else $error("%m: FillNeverOwned failed");
  FirstBeatWaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_accepted |-> !owned_i[first_buffer] && !valid_o[first_buffer])
  else $error("%m: FirstBeatWaits failed");
`endif

endmodule

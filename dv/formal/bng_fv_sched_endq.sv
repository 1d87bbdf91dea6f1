// ============================================================================
// bng_fv_sched_endq.sv : end records leave once each, in GO order
// ============================================================================

`include "bng_fv.svh"

// Records leave with occasion numbers 1, 2, 3 and on after reset, and the head
// record is offered exactly when it has been written. One occasion, chosen
// freely, is followed from the write of its record to its departure, which
// must carry the written fields.
module bng_fv_sched_endq
  import bng_pkg::*;
#(
    parameter  int unsigned Depth      = 8,
    parameter  int unsigned NumWrite   = 3,
    parameter  int unsigned JobCountW  = 8,
    localparam int unsigned IndexWidth = $clog2(Depth),
    localparam int unsigned EntryW     = $bits(sched_endq_entry_t) + JobCountW
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic      [ NumWrite-1:0]                wr_valid_i,
    input end_info_t [ NumWrite-1:0]                wr_info_i,
    input logic      [ NumWrite-1:0][JobCountW-1:0] wr_skipped_jobs_i,
    input logic                                     end_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // The queue does not carry scan_next, which the scheduler adds
    input end_info_t                                end_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                     end_ready_i,
    input logic      [    OCC_W-1:0]                head_occasion_o,
    input logic                                     emit_o,
    input logic                                     emit_cancelled_o,
    input logic      [JobCountW-1:0]                emit_skipped_jobs_o,

    // Storage, for the proof helpers only
    input logic              [Depth-1:0]                full_q,
    input sched_endq_entry_t [Depth-1:0]                entry_q,
    input logic              [Depth-1:0][JobCountW-1:0] skipped_jobs_q
);

  `BNG_FV_START_IN_RESET
  `BNG_FV_CONST(followed, OCC_W, 2 * Depth)

  // ==========================================================================
  // Expected order and followed record
  // ==========================================================================

  logic [ OCC_W-1:0] next_q;
  logic              waiting_q;
  logic [EntryW-1:0] record_q;
  logic              written;
  logic [EntryW-1:0] written_entry;
  logic [EntryW-1:0] leaving_entry;
  logic              followed_leaves;

  always_comb begin
    written       = 1'b0;
    written_entry = '0;
    for (int unsigned port = 0; port < NumWrite; port++) begin
      if (wr_valid_i[port] && wr_info_i[port].occasion == followed) begin
        written = 1'b1;
        written_entry = {
          wr_info_i[port].status,
          wr_info_i[port].decodes,
          wr_info_i[port].early,
          wr_info_i[port].skipped,
          wr_info_i[port].invalid,
          wr_skipped_jobs_i[port]
        };
      end
    end
  end

  assign leaving_entry = {
    end_o.status, end_o.decodes, end_o.early, end_o.skipped, end_o.invalid, emit_skipped_jobs_o
  };

  assign followed_leaves = emit_o && end_o.occasion == followed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q    <= OCC_W'(1);
      waiting_q <= 1'b0;
      record_q  <= '0;
    end else begin
      if (emit_o) begin
        next_q <= next_q + OCC_W'(1);
      end

      if (written) begin
        waiting_q <= 1'b1;
        record_q  <= written_entry;
      end else if (followed_leaves) begin
        waiting_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Records written and not yet left
  // ==========================================================================

  // Bit i stands for occasion next_q + i
  logic [Depth-1:0] waiting_all_q;
  logic [Depth-1:0] waiting_all_next;
  logic [NumWrite-1:0][OCC_W-1:0] offset;

  always_comb begin
    waiting_all_next = emit_o ? (waiting_all_q >> 1) : waiting_all_q;
    for (int unsigned port = 0; port < NumWrite; port++) begin
      offset[port] = wr_info_i[port].occasion - next_q - OCC_W'(emit_o);
      if (wr_valid_i[port] && offset[port] < OCC_W'(Depth)) begin
        waiting_all_next[IndexWidth'(offset[port])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_all_q <= '0;
    end else begin
      waiting_all_q <= waiting_all_next;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The scheduler writes each occasion's record once, within Depth of the
  // head, and never one occasion on two ports
  logic [NumWrite-1:0] window_ok;
  logic [NumWrite-1:0] once_ok;
  logic [NumWrite-1:0] pair_ok;

  always_comb begin
    for (int unsigned port = 0; port < NumWrite; port++) begin
      window_ok[port] = !wr_valid_i[port] || (wr_info_i[port].occasion - next_q) < OCC_W'(Depth);
      once_ok[port]   = !wr_valid_i[port] ||
                        !waiting_all_q[IndexWidth'(wr_info_i[port].occasion - next_q)];
      pair_ok[port] = 1'b1;
      for (int unsigned other = port + 1; other < NumWrite; other++) begin
        if (wr_valid_i[port] && wr_valid_i[other] &&
            wr_info_i[port].occasion == wr_info_i[other].occasion) begin
          pair_ok[port] = 1'b0;
        end
      end
    end
  end

`ifdef BNG_FV_ENDQ_WRITES_PROVED
  // The ownership proofs hold the scheduler to these rules
  WriteInWindow :
  assert property (@(posedge clk_i) !rst_ni || &window_ok);
  WriteOnce :
  assert property (@(posedge clk_i) !rst_ni || &once_ok);
  WriteOncePerCycle :
  assert property (@(posedge clk_i) !rst_ni || &pair_ok);
`elsif BNG_FORMAL
  WriteInWindow :
  assume property (@(posedge clk_i) !rst_ni || &window_ok);
  WriteOnce :
  assume property (@(posedge clk_i) !rst_ni || &once_ok);
  WriteOncePerCycle :
  assume property (@(posedge clk_i) !rst_ni || &pair_ok);
`else
  WriteInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &window_ok)
  else $error("%m: WriteInWindow failed");
  WriteOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &once_ok)
  else $error("%m: WriteOnce failed");
  WriteOncePerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &pair_ok)
  else $error("%m: WriteOncePerCycle failed");
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic record_intact;

  assign record_intact = leaving_entry == record_q &&
                         emit_cancelled_o == end_o.status[END_CANCELLED];

  // The helpers tie the reference to the storage, so that induction closes.
  // They are checked like every other property.
  logic [ Depth-1:0] full_matches;
  logic [ OCC_W-1:0] followed_offset;
  logic [EntryW-1:0] stored_entry;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      full_matches[i] = full_q[IndexWidth'(next_q+OCC_W'(i))] == waiting_all_q[i];
    end
  end

  assign followed_offset = followed - next_q;
  assign stored_entry    = {entry_q[IndexWidth'(followed)], skipped_jobs_q[IndexWidth'(followed)]};

`ifdef BNG_FORMAL
  HelperFull :
  assert property (@(posedge clk_i) !rst_ni || &full_matches);
  HelperFollowed :
  assert property (@(posedge clk_i) !rst_ni || (followed_offset < OCC_W'(Depth) ?
                   waiting_all_q[IndexWidth'(followed_offset)] == waiting_q : !waiting_q));
  HelperEntry :
  assert property (@(posedge clk_i) !rst_ni || !waiting_q || stored_entry == record_q);
`else
  HelperFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &full_matches)
  else $error("%m: HelperFull failed");
  HelperFollowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (followed_offset < OCC_W'(Depth)) |->
                   waiting_all_q[IndexWidth'(followed_offset)] == waiting_q)
  else $error("%m: HelperFollowed failed");
  HelperFollowedInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (followed_offset >= OCC_W'(Depth)) |-> !waiting_q)
  else $error("%m: HelperFollowedInWindow failed");
  HelperEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> stored_entry == record_q)
  else $error("%m: HelperEntry failed");
`endif

`ifdef BNG_FORMAL
  HeadInOrder :
  assert property (@(posedge clk_i) !rst_ni || head_occasion_o == next_q);
  LeaveInOrder :
  assert property (@(posedge clk_i) !rst_ni || !end_valid_o || end_o.occasion == next_q);
  EmitIsHandshake :
  assert property (@(posedge clk_i) !rst_ni || emit_o == (end_valid_o && end_ready_i));
  OfferedWhenWritten :
  assert property (@(posedge clk_i) !rst_ni || end_valid_o == waiting_all_q[0]);
  LeaveIntact :
  assert property (@(posedge clk_i) !rst_ni || !followed_leaves || record_intact);
`else
  HeadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_occasion_o == next_q)
  else $error("%m: HeadInOrder failed");
  LeaveInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_o |=> end_o.occasion == $past(
      end_o.occasion
  ) + OCC_W'(1))
  else $error("%m: LeaveInOrder failed");
  EmitIsHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_o == (end_valid_o && end_ready_i))
  else $error("%m: EmitIsHandshake failed");
  OfferedWhenWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid_o == waiting_all_q[0])
  else $error("%m: OfferedWhenWritten failed");
  LeaveIntact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) followed_leaves |-> record_intact)
  else $error("%m: LeaveIntact failed");
`endif

endmodule

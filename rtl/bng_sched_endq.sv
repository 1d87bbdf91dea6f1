// ============================================================================
// bng_sched_endq.sv : end records reordered into GO order
// ============================================================================

`include "bng_assert.svh"

// Records are written in any order, each into the slot named by the low bits
// of its occasion number, and leave strictly in occasion order.
module bng_sched_endq
  import bng_pkg::*;
#(
    parameter  int unsigned Depth      = 8,
    parameter  int unsigned NumWrite   = 3,
    parameter  int unsigned JobCountW  = 8,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Record writes
    input logic      [NumWrite-1:0]                wr_valid_i,
    input end_info_t [NumWrite-1:0]                wr_info_i,
    input logic      [NumWrite-1:0][JobCountW-1:0] wr_skipped_jobs_i,

    // In-order output
    output logic                      end_valid_o,
    output end_info_t                 end_o,
    input  logic                      end_ready_i,
    output logic      [    OCC_W-1:0] head_occasion_o,
    output logic                      emit_o,
    output logic                      emit_cancelled_o,
    output logic      [JobCountW-1:0] emit_skipped_jobs_o
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic              [     Depth-1:0]                full_q;
  sched_endq_entry_t [     Depth-1:0]                entry_q;
  logic              [     Depth-1:0][JobCountW-1:0] skipped_jobs_q;
  logic              [     OCC_W-1:0]                head_q;
  logic              [IndexWidth-1:0]                head_index;
  logic                                              emit;

  assign head_index = head_q[IndexWidth-1:0];
  assign emit       = end_valid_o && end_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      head_q <= OCC_W'(1);
    end else begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (emit && head_index == IndexWidth'(slot)) begin
          full_q[slot] <= 1'b0;
        end
        for (int unsigned port = 0; port < NumWrite; port++) begin
          if (wr_valid_i[port] && wr_info_i[port].occasion[IndexWidth-1:0] == IndexWidth'(slot)) begin
            full_q[slot] <= 1'b1;
          end
        end
      end
      if (emit) begin
        head_q <= head_q + OCC_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      for (int unsigned port = 0; port < NumWrite; port++) begin
        if (wr_valid_i[port] && wr_info_i[port].occasion[IndexWidth-1:0] == IndexWidth'(slot)) begin
          entry_q[slot] <= '{
              status: wr_info_i[port].status,
              decodes: wr_info_i[port].decodes,
              early: wr_info_i[port].early,
              skipped: wr_info_i[port].skipped,
              invalid: wr_info_i[port].invalid
          };
          skipped_jobs_q[slot] <= wr_skipped_jobs_i[port];
        end
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign end_valid_o = full_q[head_index];

  always_comb begin
    end_o           = '0;
    end_o.occasion  = head_q;
    end_o.status    = entry_q[head_index].status;
    end_o.decodes   = entry_q[head_index].decodes;
    end_o.early     = entry_q[head_index].early;
    end_o.skipped   = entry_q[head_index].skipped;
    end_o.invalid   = entry_q[head_index].invalid;
    end_o.scan_next = '0;
  end

  assign head_occasion_o     = head_q;
  assign emit_o              = emit;
  assign emit_cancelled_o    = emit && entry_q[head_index].status[END_CANCELLED];
  assign emit_skipped_jobs_o = emit ? skipped_jobs_q[head_index] : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef BNG_ASSERT_ON
  logic [OCC_W-1:0] last_occasion_q;
  logic             emitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_occasion_q <= '0;
      emitted_q       <= 1'b0;
    end else if (emit) begin
      last_occasion_q <= end_o.occasion;
      emitted_q       <= 1'b1;
    end
  end

  `BNG_ASSERT(EndOrder, (emit && emitted_q) |-> (end_o.occasion == last_occasion_q + OCC_W'(1)))
  `BNG_ASSERT_STABLE(EndStable, end_valid_o, end_ready_i, end_o)
  `BNG_ASSERT_KNOWN(EndValidKnown, end_valid_o)

  for (genvar port = 0; port < NumWrite; port++) begin : gen_write_checks
    logic [OCC_W-1:0] distance;
    assign distance = wr_info_i[port].occasion - head_q;

    `BNG_ASSERT(WriteInWindow, wr_valid_i[port] |-> (distance < OCC_W'(Depth)))
    `BNG_ASSERT(WriteSlotFree,
                wr_valid_i[port] |-> !full_q[wr_info_i[port].occasion[IndexWidth-1:0]])
    for (genvar other = port + 1; other < NumWrite; other++) begin : gen_pair
      `BNG_ASSERT(WriteSlotsDiffer,
                  (wr_valid_i[port] && wr_valid_i[other]) |->
                  (wr_info_i[port].occasion != wr_info_i[other].occasion))
    end
  end
`endif

endmodule

// ============================================================================
// bng_fifo.sv : small synchronous FIFO in flops
// ============================================================================

`include "bng_assert.svh"

module bng_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] push_data_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] pop_data_o,
    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);

  // Larger arrays belong behind bng_ram_sp
  if (Depth * Width > 4096) begin : gen_too_large
    $error("bng_fifo: %0d x %0d bits must use the RAM wrapper", Depth, Width);
  end

  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width-1:0] slot_q[Depth];
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [CountWidth-1:0] count_q;

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slot_q[wr_ptr_q] <= push_data_i;
    end
  end

  // The read mux is written out, so a depth that is not a power of two has no
  // out-of-range index
  always_comb begin
    pop_data_o = slot_q[0];
    for (int i = 1; i < Depth; i++) begin
      if (rd_ptr_q == PtrWidth'(i)) begin
        pop_data_o = slot_q[i];
      end
    end
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
      end

      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
      end

      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == FullCount);
  assign count_o = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `BNG_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `BNG_ASSERT(CountInRange, int'(count_q) <= int'(Depth))
  `BNG_ASSERT(PointersAgree, (empty_o || full_o) == (wr_ptr_q == rd_ptr_q))
  `BNG_ASSERT_KNOWN(PushKnown, push_i)
  `BNG_ASSERT_KNOWN(PopKnown, pop_i)

endmodule

// ============================================================================
// bng_ram_sp.sv : one-port RAM wrapper, one access per cycle
// ============================================================================

`include "bng_assert.svh"

// Read data appears in the cycle after a read (req_i && !we_i) and holds
// until the next read. Contents are not reset.
module bng_ram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 48,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef BNG_RAM_MACRO
  // Macro mapping for synthesis, selected by size. The mapping modules are in
  // syn/ and instantiate the ASAP7 fakeram macros.
  if (Depth == 2048 && Width == 48) begin : gen_macro_2048x48
    bng_ram_macro_2048x48 u_macro (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : gen_no_macro
    $error("bng_ram_sp: no macro for this size");
  end
`else
  // Simulation and elaboration model
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  `BNG_ASSERT(AddrInRange, req_i |-> (int'(addr_i) < Depth))
  `BNG_ASSERT_KNOWN(ReqKnown, req_i)
  `BNG_ASSERT(AccessKnown, req_i |-> !$isunknown({we_i, addr_i}))

endmodule

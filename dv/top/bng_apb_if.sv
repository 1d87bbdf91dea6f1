// ============================================================================
// bng_apb_if.sv : APB4 register port and interrupt
// ============================================================================

interface bng_apb_if (
    input logic clk_i,
    input logic rst_ni
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  longint unsigned cycle;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // ==========================================================================
  // Slave rules
  // ==========================================================================

  ApbKnown : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel && penable && pready) |-> !$isunknown({prdata, pslverr}))
    else $error("APB read data or PSLVERR unknown");

  IrqKnown : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(irq))
    else $error("irq_o unknown");

endinterface

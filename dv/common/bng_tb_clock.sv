// ============================================================================
// bng_tb_clock.sv : testbench clock and reset generator
// ============================================================================

module bng_tb_clock #(
    parameter int unsigned HalfPeriodPs = 1302
) (
    output logic clk_o,
    output logic rst_no
);

  timeunit 1ps; timeprecision 1ps;

  logic reset_request;
  logic released_q;

  initial begin
    clk_o = 1'b0;
    forever #(HalfPeriodPs) clk_o = ~clk_o;
  end

  logic kick;

  // Reset is low from time zero and is pulsed high between 1 ps and 2 ps,
  // before the first clock edge. The falling edge at 2 ps resets every flop,
  // so no assertion sees random state at the first clock edge, and a monitor
  // woken at time zero still sees reset.
  initial begin
    kick = 1'b0;
    reset_request = 1'b1;
    #1 kick = 1'b1;
    #1 kick = 1'b0;
  end

  always @(posedge clk_o or posedge reset_request) begin
    if (reset_request) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  assign rst_no = kick || (released_q && !reset_request);

  // Reset is asserted at once and released on a rising edge. The request is
  // dropped on the falling edge before, to avoid a race with that rising
  // edge. The task returns on the edge that releases reset, so inputs driven
  // by the caller right after it are seen in the first cycle out of reset.
  task automatic reset(int unsigned cycles);
    reset_request = 1'b1;
    repeat (cycles) @(posedge clk_o);
    @(negedge clk_o);
    reset_request = 1'b0;
    @(posedge clk_o);
  endtask

endmodule

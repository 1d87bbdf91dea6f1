// ============================================================================
// fakeram7_2048x39.sv : ASAP7 fakeram macro for netlist simulation
// ============================================================================

// Used in place of the platform's model, which ORs the write data into the
// old word and has a specify path that Icarus cannot parse. Otherwise it
// behaves alike. Every enabled cycle returns the word before the write, a
// disabled cycle returns X, and an unknown address or write enable on an
// enabled cycle makes every word X.
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int Depth = 2048;

  logic [38:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if ($isunknown(we_in) || $isunknown(addr_in)) begin
        for (int i = 0; i < Depth; i++) begin
          mem[i] <= 'x;
        end
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

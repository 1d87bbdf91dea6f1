// ============================================================================
// bng_ram_macro_2048x48.sv : CCE store word on two ASAP7 fakerams
// ============================================================================

module bng_ram_macro_2048x48 (
    input  logic        clk_i,
    input  logic        req_i,
    input  logic        we_i,
    input  logic [10:0] addr_i,
    input  logic [47:0] wdata_i,
    output logic [47:0] rdata_o
);

  localparam int unsigned HalfWidth = 24;
  localparam int unsigned MacroWidth = 39;

  logic [ 1:0][MacroWidth-1:0] macro_out;
  logic [ 1:0][MacroWidth-1:0] macro_in;
  logic                        read_q;
  logic [47:0]                 hold_q;

  // Halves
  for (genvar h = 0; h < 2; h++) begin : gen_half
    assign macro_in[h] = MacroWidth'(wdata_i[h*HalfWidth+:HalfWidth]);

    fakeram7_2048x39 u_ram (
        .rd_out (macro_out[h]),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (macro_in[h]),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
  end

  // Read data hold
  // The macro drives its output on every enabled cycle, writes included, so
  // the word of the last read is kept here as the wrapper promises.
  always_ff @(posedge clk_i) begin
    read_q <= req_i && !we_i;
    if (read_q) begin
      hold_q <= rdata_o;
    end
  end

  assign rdata_o = read_q ? {macro_out[1][HalfWidth-1:0], macro_out[0][HalfWidth-1:0]} : hold_q;

endmodule

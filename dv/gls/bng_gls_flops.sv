// ============================================================================
// bng_gls_flops.sv : ASAP7 flop models for the Verilator netlist build
// ============================================================================

// The platform's flop primitives are mis-simulated under Verilator. In the
// netlist of bng_ratrec_frozen they gave a frozen set that differs from the
// RTL, while Icarus ran the same netlist and primitives in step with the RTL.
// These models give the two flops that make synth maps their Liberty function.

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule

// Liberty: preset !RESETN and clear !SETN act on IQN, and QN is IQN
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= !D;
    end
  end

endmodule

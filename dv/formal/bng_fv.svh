// ============================================================================
// bng_fv.svh : shared set-up of the property checkers
// ============================================================================

`ifndef BNG_FV_SVH
`define BNG_FV_SVH

// BNG_FORMAL selects the one-expression form of every property, which is the
// only form SymbiYosys reads. Without it each property is concurrent SVA.

// Free choice of a checker, a solver input in proofs and a random draw in
// simulation. The proof explores every choice, a simulation one per draw. In
// proofs a choice is a register loaded from an undriven net, which setundef
// -anyseq in every script turns into a solver input. The register is needed
// because read_slang gives each read of an undriven net its own value. A
// constant choice is a register that keeps its unset initial value, which the
// solver picks, because the front end drops the anyconst attribute. A
// simulation draws it from 0 to sim_max, so that it meets values the test
// reaches.
`ifdef BNG_FORMAL
`define BNG_FV_CHOICE(name, width) \
  logic [width-1:0] name``_free; \
  logic [width-1:0] name; \
  always_ff @(posedge clk_i) name <= name``_free;
`define BNG_FV_CONST(name, width, sim_max) \
  logic [width-1:0] name; \
  always_ff @(posedge clk_i) name <= name;
`else
`define BNG_FV_CHOICE(name, width) \
  logic [width-1:0] name; \
  always_ff @(posedge clk_i) name <= width'($urandom);
`define BNG_FV_CONST(name, width, sim_max) \
  logic [width-1:0] name; \
  initial name = width'($urandom_range(sim_max, 0));
`endif

// Proofs start in reset and may reset again at any cycle. The initial value
// exists in proofs only, where it marks the first cycle.
`ifdef BNG_FORMAL
`define BNG_FV_START_IN_RESET \
  logic fv_first_q = 1'b1; \
  always_ff @(posedge clk_i) fv_first_q <= 1'b0; \
  always_comb if (fv_first_q) assume (!rst_ni);
`else
`define BNG_FV_START_IN_RESET
`endif

`endif

// ============================================================================
// bng_sc_order.sv : least reliable positions of RATE1 and SPC leaves
// ============================================================================

`include "bng_assert.svh"

module bng_sc_order
  import bng_pkg::*;
#(
    localparam int unsigned PosW  = LEAF_LOG_MAX,
    localparam int unsigned MagW  = LLR_MAG_W,
    localparam int unsigned Ranks = L,
    localparam int unsigned RankW = $clog2(Ranks + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         start_i,
    input  logic [LOG_N_W-1:0]                           size_log_i,
    input  llr_t [      L-1:0][LANE_ELEMS-1:0]           llr_i,
    output logic                                         busy_o,
    output logic [  RankW-1:0]                           count_o,
    output logic [      L-1:0][     Ranks-1:0][PosW-1:0] pos_o,
    output logic [      L-1:0][     Ranks-1:0][MagW-1:0] mag_o,
    output logic [      L-1:0][  LEAF_MAX-1:0]           hard_o,
    output logic [      L-1:0]                           parity_o
);

  // The tree keeps the left entry on equal keys, so ties go to the lower
  // position.
  function automatic sc_order_entry_t least(sc_order_entry_t [LEAF_MAX-1:0] entries);
    sc_order_entry_t level[LEAF_MAX];
    for (int unsigned e = 0; e < LEAF_MAX; e++) begin
      level[e] = entries[e];
    end
    for (int unsigned width = LEAF_MAX / 2; width >= 1; width = width / 2) begin
      for (int unsigned e = 0; e < width; e++) begin
        level[e] = ({level[2*e+1].out, level[2*e+1].mag} < {level[2*e].out, level[2*e].mag})
                 ? level[2*e+1] : level[2*e];
      end
    end
    return level[0];
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================

  logic [L-1:0][LEAF_MAX-1:0][MagW-1:0] llr_mag_q;
  logic [L-1:0][LEAF_MAX-1:0] out_q;
  logic [L-1:0][Ranks-1:0][PosW-1:0] rank_pos_q;
  logic [L-1:0][Ranks-1:0][MagW-1:0] rank_mag_q;
  logic [L-1:0][LEAF_MAX-1:0] out_d;
  logic [L-1:0][LEAF_MAX-1:0] hard_q;
  logic [RankW-1:0] count_q;
  logic [RankW-1:0] need_q;
  logic run;

  assign run = (count_q != need_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int unsigned k = 0; k < L; k++) begin
        for (int unsigned e = 0; e < LEAF_MAX; e++) begin
          llr_mag_q[k][e] <= llr_i[k][e][LLR_W-1] ? MagW'(-llr_i[k][e]) : MagW'(llr_i[k][e]);
          hard_q[k][e] <= llr_i[k][e][LLR_W-1] && ((e >> size_log_i) == 0);
        end
      end
    end
  end

  // ==========================================================================
  // One position a cycle
  // ==========================================================================

  sc_order_entry_t [L-1:0] taken;

  for (genvar k = 0; k < L; k++) begin : gen_lane
    sc_order_entry_t [LEAF_MAX-1:0] entries;

    for (genvar e = 0; e < LEAF_MAX; e++) begin : gen_entry
      assign entries[e] = '{out: out_q[k][e], mag: llr_mag_q[k][e], pos: PosW'(e)};
    end

    assign taken[k] = least(entries);

    always_comb begin
      out_d[k] = out_q[k];
      if (run) begin
        out_d[k][taken[k].pos] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run) begin
      for (int unsigned k = 0; k < L; k++) begin
        rank_pos_q[k][count_q[RankW-2:0]] <= taken[k].pos;
        rank_mag_q[k][count_q[RankW-2:0]] <= taken[k].mag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      need_q  <= '0;
      out_q   <= '0;
    end else if (start_i) begin
      count_q <= '0;
      need_q  <= (int'(size_log_i) >= $clog2(Ranks)) ? RankW'(Ranks) : RankW'(1 << size_log_i);
      for (int unsigned e = 0; e < LEAF_MAX; e++) begin
        for (int unsigned k = 0; k < L; k++) begin
          out_q[k][e] <= ((e >> size_log_i) != 0);
        end
      end
    end else if (run) begin
      count_q <= count_q + 1'b1;
      out_q   <= out_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign busy_o  = run;
  assign count_o = count_q;
  assign pos_o   = rank_pos_q;
  assign mag_o   = rank_mag_q;
  assign hard_o  = hard_q;

  for (genvar k = 0; k < L; k++) begin : gen_parity
    assign parity_o[k] = ^hard_q[k];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(SizeInRange, start_i |-> (size_log_i != '0) && (int'(size_log_i) <= LEAF_LOG_MAX))
  `BNG_ASSERT(NoStartWhileRunning, start_i |-> !run)
  `BNG_ASSERT(TakenWasFree, run |-> !taken[0].out)
  `BNG_ASSERT(CountBounded, count_q <= need_q)
  `BNG_ASSERT_KNOWN(CountKnown, count_q)

endmodule

// ============================================================================
// bng_crc.sv : distributed CRC, final choice and result register
// ============================================================================

`include "bng_assert.svh"

module bng_crc
  import bng_pkg::*;
  import bng_crc_tables_pkg::CRC_BITS;
  import bng_crc_tables_pkg::CRC_XM;
  import bng_crc_tables_pkg::CRC_XM_SIZE;
  import bng_crc_tables_pkg::CRC_SEED;
  import bng_crc_tables_pkg::CRC_SEED_SIZE;
#(
    parameter build_e Build = BUILD_UE
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode set-up
    input logic                              dec_start_i,
    input core_job_t                         dec_job_i,
    input logic      [K_MAX-1:0][INFO_W-1:0] kmap_i,

    // Selection and leaves
    input  logic       sel_valid_i,
    input  sel_bcast_t sel_i,
    input  logic       leaf_valid_i,
    input  leaf_info_t leaf_i,
    output logic       flag_valid_o,
    output logic       all_flagged_o,

    // Final choice
    input  logic            dec_end_i,
    input  logic            early_i,
    input  metric_t [L-1:0] metrics_i,
    input  logic    [L-1:0] active_i,
    output logic            final_wait_o,
    output logic            dec_release_o,

    // Result
    output logic         result_valid_o,
    output core_result_t result_o,
    input  logic         result_ready_i
);

  localparam int unsigned Window = LEAF_INFO_MAX;
  localparam int unsigned CrcLow = 8;  // CRC bits checked against the syndrome
  localparam int unsigned SbitW = $clog2(CRC_BITS);
  localparam int unsigned ReadBits = 8;  // payload readout, information bits a cycle
  localparam int unsigned ReadSteps = (K_MAX + ReadBits - 1) / ReadBits;  // 21
  localparam int unsigned StepW = $clog2(ReadSteps + 1);

  typedef logic [INFO_W-1:0] info_t;
  typedef logic [CRC_BITS-1:0] syndrome_t;
  typedef logic [NUM_RNTI-1:0] rnti_mask_t;
  typedef logic [K_MAX-1:0] row_t;

  // Tables padded to the index range, so no read falls outside a table
  localparam int unsigned TableSize = 1 << INFO_W;

  typedef syndrome_t [TableSize-1:0] table_t;

  function automatic table_t pad_columns();
    table_t padded = '0;
    for (int m = 0; m < CRC_XM_SIZE; m++) begin
      padded[m] = CRC_XM[m];
    end
    return padded;
  endfunction

  function automatic table_t pad_seeds();
    table_t padded = '0;
    for (int a = 0; a < CRC_SEED_SIZE; a++) begin
      padded[a] = CRC_SEED[a];
    end
    return padded;
  endfunction

  localparam table_t Columns = pad_columns();
  localparam table_t Seeds = pad_seeds();

  // Per information bit of the window j0 to j0 + 31
  typedef struct packed {
    logic             payload;   // payload bit, adds its column
    logic             crc_low;   // CRC bit 0 to 7
    logic             crc_rnti;  // CRC bit 8 to 23, ue build
    logic [SbitW-1:0] sbit;      // syndrome bit 23 - k
    rnti_mask_t       rnti_bit;  // bit 23 - k of each RNTI
    syndrome_t        column;    // x^(A + 23 - i) mod g(x)
  } window_t;

  typedef enum logic [1:0] {
    FIN_IDLE   = 2'd0,
    FIN_RANK   = 2'd1,
    FIN_MARGIN = 2'd2,
    FIN_READY  = 2'd3
  } fin_state_e;

  // ==========================================================================
  // Information-bit window
  // ==========================================================================

  // The window follows j0 with two registers: the K map entries one cycle
  // after j0 moves, and their columns and checks one cycle later. A leaf must
  // therefore come at least two cycles after the previous leaf or the decode
  // start, which the selection latency always gives.
  info_t                j0_q;
  info_t                j0_d;
  info_t   [Window-1:0] pi_win_q;
  window_t [Window-1:0] win_q;

  info_t                code_a;
  info_t                code_k;

  assign code_a = info_t'(dec_job_i.job.a);
  assign code_k = info_t'(dec_job_i.code.k);

  logic [K_MAX*INFO_W-1:0] kmap_flat;
  // Only the low Window entries of the shifted map are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [K_MAX*INFO_W-1:0] kmap_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kmap_flat    = kmap_i;
  assign kmap_shifted = kmap_flat >> {j0_d, 3'b000};

  always_ff @(posedge clk_i) begin
    pi_win_q <= kmap_shifted[Window*INFO_W-1:0];
  end

  window_t [Window-1:0] win_d;

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      info_t exponent;
      info_t crc_index;

      exponent = code_a + info_t'(CRC_BITS - 1) - pi_win_q[t];
      crc_index = pi_win_q[t] - code_a;

      win_d[t] = '0;
      win_d[t].payload = (pi_win_q[t] < code_a);
      win_d[t].crc_low = !win_d[t].payload && (crc_index < info_t'(CrcLow));
      win_d[t].crc_rnti = (Build == BUILD_UE) && !win_d[t].payload &&
                          (crc_index >= info_t'(CrcLow)) && (crc_index < info_t'(CRC_BITS));
      win_d[t].sbit = SbitW'(CRC_BITS - 1) - crc_index[SbitW-1:0];
      for (int q = 0; q < NUM_RNTI; q++) begin
        win_d[t].rnti_bit[q] = dec_job_i.job.rntis.value[q][win_d[t].sbit[3:0]];
      end
      if (win_d[t].payload) begin
        win_d[t].column = Columns[exponent];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_q <= win_d;
  end

  // ==========================================================================
  // Per-slot state
  // ==========================================================================

  syndrome_t  [L-1:0] syn_q;
  rnti_mask_t [L-1:0] mask_q;
  logic       [L-1:0] flag_q;
  row_t       [L-1:0] row_q;
  logic       [L-1:0] active_q;

  // Survivor copy, applied before the leaf update of the same cycle
  syndrome_t  [L-1:0] syn_perm;
  row_t       [L-1:0] row_perm;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      syn_perm[s] = sel_valid_i ? syn_q[sel_i.parent[s]] : syn_q[s];
      row_perm[s] = sel_valid_i ? row_q[sel_i.parent[s]] : row_q[s];
    end
  end

  // ==========================================================================
  // Leaf update: syndrome and decided bits
  // ==========================================================================

  logic [Window-1:0] in_leaf;

  always_comb begin
    for (int t = 0; t < Window; t++) begin
      in_leaf[t] = (LEAF_INFO_W'(t) < leaf_i.count);
    end
  end

  syndrome_t [     L-1:0] syn_leaf;
  row_t      [     L-1:0] row_leaf;
  row_t                   write_mask;
  logic      [Window-1:0] leaf_bits;

  assign write_mask = row_t'(in_leaf) << j0_q;

  always_comb begin
    for (int s = 0; s < L; s++) begin
      syn_leaf[s] = syn_perm[s];
      for (int t = 0; t < Window; t++) begin
        if (leaf_i.u[s][t] && in_leaf[t] && win_q[t].payload) begin
          syn_leaf[s] ^= win_q[t].column;
        end
      end
      leaf_bits   = leaf_i.u[s] & in_leaf;
      row_leaf[s] = (row_perm[s] & ~write_mask) | (row_t'(leaf_bits) << j0_q);
    end
  end

  always_comb begin
    j0_d = j0_q;
    if (dec_start_i) begin
      j0_d = '0;
    end else if (leaf_valid_i) begin
      j0_d = j0_q + info_t'(leaf_i.count);
    end
  end

  // ==========================================================================
  // CRC checks, the cycle after the leaf
  // ==========================================================================

  logic                          check_q;
  logic [Window-1:0]             check_in_leaf_q;
  logic [     L-1:0][Window-1:0] check_u_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= leaf_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    check_in_leaf_q <= in_leaf;
    for (int s = 0; s < L; s++) begin
      check_u_q[s] <= leaf_i.u[s] & in_leaf;
    end
  end

  function automatic logic syndrome_bit(syndrome_t syndrome, logic [SbitW-1:0] index);
    logic [(1<<SbitW)-1:0] padded;
    padded = (1 << SbitW)'(syndrome);
    return padded[index];
  endfunction

  rnti_mask_t [L-1:0] mask_chk;
  logic       [L-1:0] flag_chk;
  logic               rnti_seen;

  always_comb begin
    rnti_seen = 1'b0;
    for (int t = 0; t < Window; t++) begin
      rnti_seen |= check_in_leaf_q[t] && win_q[t].crc_rnti;
    end

    for (int s = 0; s < L; s++) begin
      logic       low_fail;
      rnti_mask_t cleared;

      low_fail = 1'b0;
      cleared  = '0;
      for (int t = 0; t < Window; t++) begin
        logic differs;
        differs = check_u_q[s][t] ^ syndrome_bit(syn_q[s], win_q[t].sbit);
        if (check_in_leaf_q[t] && win_q[t].crc_low && differs) begin
          low_fail = 1'b1;
        end
        if (check_in_leaf_q[t] && win_q[t].crc_rnti) begin
          cleared |= {NUM_RNTI{differs}} ^ win_q[t].rnti_bit;
        end
      end

      mask_chk[s] = mask_q[s];
      flag_chk[s] = flag_q[s];
      if (check_q) begin
        mask_chk[s] = mask_q[s] & ~cleared;
        flag_chk[s] = flag_q[s] || low_fail || (rnti_seen && mask_chk[s] == '0);
      end
    end
  end

  assign flag_valid_o  = check_q;
  assign all_flagged_o = &(flag_chk | ~active_q);

  // ==========================================================================
  // Slot registers
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < L; s++) begin
      if (dec_start_i) begin
        syn_q[s] <= Seeds[code_a];
        row_q[s] <= '0;
      end else if (leaf_valid_i) begin
        syn_q[s] <= syn_leaf[s];
        row_q[s] <= row_leaf[s];
      end else if (sel_valid_i) begin
        syn_q[s] <= syn_perm[s];
        row_q[s] <= row_perm[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      j0_q     <= '0;
      mask_q   <= '0;
      flag_q   <= '0;
      active_q <= '0;
    end else begin
      j0_q <= j0_d;
      if (dec_start_i) begin
        mask_q   <= {L{dec_job_i.job.rntis.valid}};
        flag_q   <= '0;
        active_q <= L'(1);
      end else begin
        for (int s = 0; s < L; s++) begin
          mask_q[s] <= sel_valid_i ? mask_chk[sel_i.parent[s]] : mask_chk[s];
          flag_q[s] <= sel_valid_i ? flag_chk[sel_i.parent[s]] : flag_chk[s];
        end
        if (sel_valid_i) begin
          active_q <= sel_i.active;
        end
      end
    end
  end

  // ==========================================================================
  // Final choice
  // ==========================================================================

  fin_state_e                fin_state_q;
  metric_t    [L-1:0]        fin_metric_q;
  logic       [L-1:0]        fin_active_q;
  logic       [L-1:0]        fin_eligible_q;
  logic                      fin_early_q;
  logic       [L-1:0]        fin_chosen_q;
  logic                      fin_detected_q;
  logic       [L-1:0][L-1:0] fin_precedes_q;
  margin_t                   fin_margin_q;
  logic                      latch;
  logic                      result_busy_q;

  // precedes[a][b]: slot a precedes slot b by metric, then by slot
  logic       [L-1:0][L-1:0] precedes;
  logic       [L-1:0]        chosen;

  always_comb begin
    precedes = '0;
    for (int a = 0; a < L; a++) begin
      for (int b = 0; b < L; b++) begin
        if (a < b) begin
          precedes[a][b] = (fin_metric_q[a] <= fin_metric_q[b]);
        end else if (a > b) begin
          precedes[a][b] = (fin_metric_q[a] < fin_metric_q[b]);
        end
      end
    end

    for (int s = 0; s < L; s++) begin
      chosen[s] = fin_eligible_q[s];
      for (int r = 0; r < L; r++) begin
        if (r != s && fin_eligible_q[r] && !precedes[s][r]) begin
          chosen[s] = 1'b0;
        end
      end
    end
  end

  // Margin to the best other active slot, flagged or not
  logic    [     L-1:0] runner_up;
  metric_t              chosen_metric;
  metric_t              runner_up_metric;
  logic    [METRIC_W:0] margin_wide;
  margin_t              margin;

  always_comb begin
    chosen_metric    = '0;
    runner_up_metric = '0;
    for (int s = 0; s < L; s++) begin
      runner_up[s] = fin_active_q[s] && !fin_chosen_q[s];
      for (int r = 0; r < L; r++) begin
        if (r != s && fin_active_q[r] && !fin_chosen_q[r] && !fin_precedes_q[s][r]) begin
          runner_up[s] = 1'b0;
        end
      end
      chosen_metric |= fin_chosen_q[s] ? fin_metric_q[s] : '0;
      runner_up_metric |= runner_up[s] ? fin_metric_q[s] : '0;
    end

    margin_wide = {1'b0, runner_up_metric} - {1'b0, chosen_metric};
    if (runner_up == '0) begin
      margin = margin_t'(16'sh7FFF);
    end else if (!margin_wide[METRIC_W] && margin_wide[METRIC_W-1]) begin
      margin = margin_t'(16'sh7FFF);
    end else if (margin_wide[METRIC_W] && !margin_wide[METRIC_W-1]) begin
      margin = margin_t'(16'sh8000);
    end else begin
      margin = margin_t'(margin_wide[METRIC_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_q <= FIN_IDLE;
    end else begin
      case (fin_state_q)
        FIN_IDLE: begin
          if (dec_end_i && !check_q && !leaf_valid_i) begin
            fin_state_q <= FIN_RANK;
          end
        end
        FIN_RANK: fin_state_q <= FIN_MARGIN;
        FIN_MARGIN: fin_state_q <= FIN_READY;
        FIN_READY: begin
          if (latch) begin
            fin_state_q <= FIN_IDLE;
          end
        end
        default: fin_state_q <= FIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_state_q == FIN_IDLE) begin
      fin_metric_q   <= metrics_i;
      fin_active_q   <= active_i;
      fin_eligible_q <= early_i ? '0 : (active_i & ~flag_q);
      fin_early_q    <= early_i;
    end

    if (fin_state_q == FIN_RANK) begin
      fin_chosen_q   <= chosen;
      fin_detected_q <= (fin_eligible_q != '0);
      fin_precedes_q <= precedes;
    end

    if (fin_state_q == FIN_MARGIN) begin
      fin_margin_q <= margin;
    end
  end

  assign latch         = (fin_state_q == FIN_READY) && !result_busy_q;
  assign final_wait_o  = !latch;
  assign dec_release_o = latch;

  // ==========================================================================
  // Result register and payload readout
  // ==========================================================================

  // The chosen row and the K map are copied at the latch, because the channel
  // buffer that holds the map is released in the same cycle.
  job_t                    res_job_q;
  logic                    res_detected_q;
  logic                    res_early_q;
  logic       [       1:0] res_rnti_slot_q;
  logic       [RNTI_W-1:0] res_rnti_q;
  margin_t                 res_margin_q;
  info_t                   res_k_q;
  logic       [ A_MAX-1:0] payload_q;
  row_t                    read_row_q;
  info_t      [ K_MAX-1:0] read_map_q;
  logic       [ StepW-1:0] read_step_q;
  logic                    reading_q;
  logic                    result_valid_q;

  row_t                    chosen_row;
  rnti_mask_t              chosen_mask;
  logic       [       1:0] rnti_slot;

  always_comb begin
    chosen_row  = '0;
    chosen_mask = '0;
    for (int s = 0; s < L; s++) begin
      chosen_row |= fin_chosen_q[s] ? row_q[s] : '0;
      chosen_mask |= fin_chosen_q[s] ? mask_q[s] : '0;
    end

    rnti_slot = '0;
    for (int q = NUM_RNTI - 1; q >= 0; q--) begin
      if (chosen_mask[q]) begin
        rnti_slot = 2'(q);
      end
    end
  end

  logic [A_MAX-1:0] read_hit;

  always_comb begin
    int read_base;

    read_base = int'(read_step_q) * ReadBits;
    read_hit  = '0;
    for (int b = 0; b < ReadBits; b++) begin
      if (read_row_q[b] && read_map_q[b] < info_t'(res_job_q.a) && (read_base + b) < int'(res_k_q))
      begin
        for (int i = 0; i < A_MAX; i++) begin
          read_hit[i] |= (read_map_q[b] == info_t'(i));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (latch) begin
      res_job_q       <= dec_job_i.job;
      res_detected_q  <= fin_detected_q;
      res_early_q     <= fin_early_q;
      res_k_q         <= code_k;
      read_row_q      <= chosen_row;
      read_map_q      <= kmap_i;
      payload_q       <= '0;
      res_rnti_slot_q <= '0;
      res_rnti_q      <= '0;
      res_margin_q    <= '0;
      if (fin_detected_q) begin
        res_margin_q <= fin_margin_q;
        if (Build == BUILD_UE) begin
          res_rnti_slot_q <= rnti_slot;
          res_rnti_q      <= dec_job_i.job.rntis.value[rnti_slot];
        end
      end
    end else if (reading_q) begin
      read_row_q <= read_row_q >> ReadBits;
      read_map_q <= read_map_q >> (ReadBits * INFO_W);
      payload_q  <= payload_q | read_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_busy_q  <= 1'b0;
      reading_q      <= 1'b0;
      read_step_q    <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (latch) begin
        result_busy_q <= 1'b1;
        reading_q     <= 1'b1;
        read_step_q   <= '0;
      end else if (reading_q) begin
        read_step_q <= read_step_q + 1'b1;
        if (read_step_q == StepW'(ReadSteps - 1)) begin
          reading_q      <= 1'b0;
          result_valid_q <= 1'b1;
        end
      end else if (result_valid_q && result_ready_i) begin
        result_valid_q <= 1'b0;
        result_busy_q  <= 1'b0;
      end
    end
  end

  always_comb begin
    result_o           = '0;
    result_o.job       = res_job_q;
    result_o.detected  = res_detected_q;
    result_o.early     = res_early_q;
    result_o.rnti_slot = res_rnti_slot_q;
    result_o.rnti      = res_rnti_q;
    result_o.margin    = res_margin_q;
    result_o.payload   = payload_q;
  end

  assign result_valid_o = result_valid_q;

  // The CRC state follows the parent map only. The choice bits arrive again as
  // u in leaf_info_t, and the decode end comes on dec_end_i.
  logic unused_inputs;

  assign unused_inputs = ^{sel_i.choice, leaf_i.last};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(DecStartKnown, dec_start_i)
  `BNG_ASSERT_KNOWN(SelValidKnown, sel_valid_i)
  `BNG_ASSERT_KNOWN(LeafValidKnown, leaf_valid_i)
  `BNG_ASSERT_KNOWN(DecEndKnown, dec_end_i)
  `BNG_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `BNG_ASSERT_STABLE(ResultHeld, result_valid_o, result_ready_i, result_o)
  `BNG_ASSERT(LeafCountInRange, leaf_valid_i |-> leaf_i.count <= LEAF_INFO_W'(LEAF_INFO_MAX))
  `BNG_ASSERT(LeafWithinK, leaf_valid_i |-> (j0_q + info_t'(leaf_i.count)) <= code_k)
  `BNG_ASSERT(LeafSpacing, leaf_valid_i |=> !leaf_valid_i)
  `BNG_ASSERT(LeafAfterStart, dec_start_i |=> !leaf_valid_i)
  `BNG_ASSERT(StartWhenIdle, dec_start_i |-> fin_state_q == FIN_IDLE && !check_q && !leaf_valid_i)
  `BNG_ASSERT(DecEndHeld, dec_end_i && final_wait_o |=> dec_end_i)
  `BNG_ASSERT(LatchWithDecEnd, latch |-> dec_end_i)
  `BNG_ASSERT(NoLeafAfterEnd, fin_state_q != FIN_IDLE |-> !leaf_valid_i && !sel_valid_i)
  `BNG_ASSERT(
      ActiveAgreesWithList,
      fin_state_q == FIN_IDLE && !sel_valid_i && !dec_start_i && active_q != '0 |-> active_q == active_i)
  `BNG_ASSERT(ChosenIsOneHot, fin_state_q == FIN_MARGIN |-> $onehot0(fin_chosen_q))
  `BNG_ASSERT(UnflaggedHasRnti,
              Build == BUILD_UE && fin_state_q == FIN_READY && fin_detected_q |-> chosen_mask != '0)

endmodule

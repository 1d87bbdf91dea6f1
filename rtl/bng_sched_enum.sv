// ============================================================================
// bng_sched_enum.sv : ue job enumerator, merge and two-ended dispatch
// ============================================================================

`include "bng_assert.svh"

module bng_sched_enum
  import bng_pkg::*;
#(
    parameter int unsigned JobCountW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Occasion start and stop
    input logic                              start_i,
    // The scan settings of the configuration are read by a scan enumerator only
    /* verilator lint_off UNUSEDSIGNAL */
    input occ_config_t                       start_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [STORE_LLR_IDX_W-1:0] start_fill_len_i,
    input logic        [          OCC_W-1:0] run_occasion_i,
    input logic                              run_buffer_i,
    input logic                              issue_i,
    input logic                              flush_i,

    // Channel buffer credits
    input logic [NUM_CORES-1:0] chan_release_i,

    // Jobs to rate recovery
    output logic job_valid_o,
    output job_t job_o,
    input  logic job_ready_i,
    output logic offer_o,

    // Occasion state for the end record
    output logic                 remaining_o,
    output logic [ NUM_CAND-1:0] skipped_o,
    output logic [JobCountW-1:0] skipped_jobs_o,
    output logic [ NUM_CAND-1:0] invalid_o,
    output logic                 short_fill_o
);

  localparam int unsigned CandIdxW = $clog2(NUM_CAND);
  localparam int unsigned CreditW = 2;
  localparam int unsigned Credits = 2;
  localparam int unsigned AlCodes = 2 ** AL_LOG2_W;
  localparam int unsigned LastCceW = CCE_W + 1;
  localparam int unsigned EndLlrW = STORE_LLR_IDX_W + 1;
  localparam int unsigned CreditSumW = CreditW + 2;
  localparam int unsigned CountLeaves = 2 ** $clog2(NUM_CAND);

  typedef logic [NUM_CAND-1:0][NUM_SIZES-1:0] job_mask_t;

  // ==========================================================================
  // Priority helpers
  // ==========================================================================

  // Prefix ORs are built as log-depth trees to keep the pick within a cycle
  function automatic logic [NUM_CAND-1:0] lowest_bit(logic [NUM_CAND-1:0] mask);
    logic [NUM_CAND-1:0] below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < NUM_CAND; shift <<= 1) begin
      below |= below << shift;
    end
    return mask & ~below;
  endfunction

  function automatic logic [NUM_CAND-1:0] highest_bit(logic [NUM_CAND-1:0] mask);
    logic [NUM_CAND-1:0] above;
    above = mask >> 1;
    for (int unsigned shift = 1; shift < NUM_CAND; shift <<= 1) begin
      above |= above >> shift;
    end
    return mask & ~above;
  endfunction

  function automatic logic [CandIdxW-1:0] encode(logic [NUM_CAND-1:0] onehot);
    logic [CandIdxW-1:0] index;
    for (int unsigned b = 0; b < CandIdxW; b++) begin
      logic [NUM_CAND-1:0] with_bit;
      for (int unsigned i = 0; i < NUM_CAND; i++) begin
        with_bit[i] = i[b];
      end
      index[b] = |(onehot & with_bit);
    end
    return index;
  endfunction

  // Field of the one candidate selected by a one-hot row mask
  function automatic logic [NUM_SIZES-1:0] row_sizes(job_mask_t jobs, logic [NUM_CAND-1:0] row);
    logic [NUM_SIZES-1:0] sizes;
    for (int unsigned s = 0; s < NUM_SIZES; s++) begin
      logic [NUM_CAND-1:0] column;
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        column[c] = jobs[c][s];
      end
      sizes[s] = |(row & column);
    end
    return sizes;
  endfunction

  function automatic logic [SIZE_IDX_W-1:0] last_size(logic [NUM_SIZES-1:0] mask);
    logic [SIZE_IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NUM_SIZES; i++) begin
      if (mask[i]) index = SIZE_IDX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [JobCountW-1:0] count_jobs(job_mask_t mask);
    logic [CountLeaves-1:0][JobCountW-1:0] sum;
    for (int unsigned c = 0; c < CountLeaves; c++) begin
      sum[c] = '0;
      if (c < NUM_CAND) begin
        for (int unsigned s = 0; s < NUM_SIZES; s++) begin
          sum[c] += JobCountW'(mask[c][s]);
        end
      end
    end
    for (int unsigned width = CountLeaves / 2; width > 0; width >>= 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // ==========================================================================
  // Occasion tables
  // ==========================================================================

  cand_desc_t  [       NUM_CAND-1:0]               run_cands_q;
  logic        [      NUM_SIZES-1:0][     A_W-1:0] run_sizes_q;
  logic        [     CCE_LLRS_W-1:0]               run_cce_llrs_q;
  rnti_table_t                                     run_rntis_q;
  logic        [       MARGIN_W-2:0]               run_threshold_q;
  logic        [STORE_LLR_IDX_W-1:0]               fill_len_q;
  job_mask_t                                       pend_q;
  logic        [       NUM_CAND-1:0]               invalid_q;
  logic                                            short_fill_q;
  logic        [         NUM_AL-1:0][NUM_CAND-1:0] al_rows_q;

  // Jobs outside the CORESET or with E below K never enter the pending set
  job_mask_t                                       start_bad;
  logic        [         NUM_AL-1:0][NUM_CAND-1:0] start_al_rows;

  always_comb begin
    logic [ AlCodes-1:0][NUM_SIZES-1:0] e_short;
    logic [LastCceW-1:0]                last_cce;
    logic                               outside;

    for (int unsigned al = 0; al < AlCodes; al++) begin
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        if (al < NUM_AL) begin
          e_short[al][s] = (E_W'(start_cfg_i.cce_llrs) << al) <
                           (E_W'(start_cfg_i.sizes[s]) + E_W'(CRC_LEN));
        end else begin
          e_short[al][s] = 1'b1;
        end
      end
    end

    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      last_cce = LastCceW'(start_cfg_i.cands[c].first_cce) +
                 (LastCceW'(1) << start_cfg_i.cands[c].al_log2);
      outside = last_cce > LastCceW'(start_cfg_i.n_cce);
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        start_bad[c][s] = outside || e_short[start_cfg_i.cands[c].al_log2][s];
      end
      for (int unsigned al = 0; al < NUM_AL; al++) begin
        start_al_rows[al][c] = start_cfg_i.cands[c].al_log2 == AL_LOG2_W'(al);
      end
    end
  end

  // ==========================================================================
  // Pick: two-ended selection over the pending jobs
  // ==========================================================================

  logic                                         m_valid_q;
  logic      [       NUM_CAND-1:0]              m_row_q;
  logic      [     SIZE_IDX_W-1:0]              m_size_q;
  logic      [         CORE_W-1:0]              m_core_q;

  logic                                         v_valid_q;
  logic      [       NUM_CAND-1:0]              v_cover_q;
  logic      [     SIZE_IDX_W-1:0]              v_size_q;
  logic      [         CORE_W-1:0]              v_core_q;
  logic      [          CCE_W-1:0]              v_first_cce_q;
  logic      [      AL_LOG2_W-1:0]              v_al_log2_q;
  logic      [            A_W-1:0]              v_a_q;
  logic      [            E_W-1:0]              v_e_q;
  logic      [STORE_LLR_IDX_W-1:0]              v_llr_start_q;

  logic                                         job_valid_q;
  job_t                                         job_q;

  logic      [      NUM_CORES-1:0][CreditW-1:0] credit_q;
  logic                                         last_core_q;

  job_mask_t                                    avail;
  logic      [       NUM_CAND-1:0]              row_any;
  logic      [         NUM_AL-1:0]              al_any;
  logic      [       NUM_CAND-1:0]              front_rows;
  logic      [       NUM_CAND-1:0]              back_rows;
  logic      [       NUM_CAND-1:0]              front_row;
  logic      [       NUM_CAND-1:0]              back_row;
  logic      [      NUM_SIZES-1:0]              front_sizes;
  logic      [      NUM_SIZES-1:0]              back_sizes;
  logic      [     SIZE_IDX_W-1:0]              front_size;
  logic      [     SIZE_IDX_W-1:0]              back_size;
  logic      [      NUM_CORES-1:0]              can_take;
  logic                                         pick_core;
  logic                                         pick;

  // The job group in stage V is still pending until it leaves, so it is
  // masked here to avoid picking it twice.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        avail[c][s] = pend_q[c][s] && !(v_valid_q && v_cover_q[c] && v_size_q == SIZE_IDX_W'(s));
      end
      row_any[c] = |avail[c];
    end

    front_rows = '0;
    back_rows  = '0;
    for (int unsigned al = 0; al < NUM_AL; al++) begin
      al_any[al] = |(row_any & al_rows_q[al]);
      if (al_any[al]) front_rows = row_any & al_rows_q[al];
    end
    for (int al = NUM_AL - 1; al >= 0; al--) begin
      if (al_any[al]) back_rows = row_any & al_rows_q[al];
    end
  end

  assign front_row = lowest_bit(front_rows);
  assign back_row = highest_bit(back_rows);
  assign front_sizes = row_sizes(avail, front_row);
  assign back_sizes = row_sizes(avail, back_row);

  assign front_size = lowest_size(front_sizes);
  assign back_size = last_size(back_sizes);

  // Core choice
  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      can_take[core] = credit_q[core] != '0;
    end
    if (can_take[0] && can_take[NUM_CORES-1]) begin
      if (credit_q[NUM_CORES-1] != credit_q[0]) begin
        pick_core = credit_q[NUM_CORES-1] > credit_q[0];
      end else begin
        pick_core = !last_core_q;
      end
    end else begin
      pick_core = !can_take[0];
    end
  end

  assign pick = issue_i && !flush_i && !start_i && !m_valid_q && (|row_any) && (|can_take);

  // ==========================================================================
  // Stage M: merge compare and job fields
  // ==========================================================================

  logic [          CCE_W-1:0] m_first_cce;
  logic [      AL_LOG2_W-1:0] m_al_log2;
  logic [       NUM_CAND-1:0] m_cover;
  logic [STORE_LLR_IDX_W-1:0] m_llr_start;
  logic                       m_advance;

  logic                       v_short;
  logic                       v_leave;
  logic                       v_drop;
  logic [        EndLlrW-1:0] v_end_llr;
  logic [       NUM_CAND-1:0] v_lowest;
  logic                       out_free;

  always_comb begin
    for (int unsigned b = 0; b < CCE_W; b++) begin
      logic [NUM_CAND-1:0] column;
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        column[c] = run_cands_q[c].first_cce[b];
      end
      m_first_cce[b] = |(m_row_q & column);
    end
    for (int unsigned b = 0; b < AL_LOG2_W; b++) begin
      logic [NUM_CAND-1:0] column;
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        column[c] = run_cands_q[c].al_log2[b];
      end
      m_al_log2[b] = |(m_row_q & column);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      m_cover[c] = run_cands_q[c].first_cce == m_first_cce &&
                   run_cands_q[c].al_log2 == m_al_log2 &&
                   run_cands_q[c].size_mask[m_size_q];
    end
  end

  assign m_llr_start = STORE_LLR_IDX_W'(m_first_cce) *
                       STORE_LLR_IDX_W'(run_cce_llrs_q);
  assign m_advance   = m_valid_q && !flush_i && (!v_valid_q || v_leave);

  // ==========================================================================
  // Stage V: fill check and hand-over
  // ==========================================================================

  assign v_end_llr = EndLlrW'(v_llr_start_q) + EndLlrW'(v_e_q);
  assign v_short   = v_end_llr > EndLlrW'(fill_len_q);
  assign out_free  = !job_valid_q || job_ready_i;
  assign v_leave   = v_valid_q && !flush_i && (v_short || out_free);
  assign v_drop    = v_leave && v_short;
  assign offer_o   = v_leave && !v_short;
  assign v_lowest  = lowest_bit(v_cover_q);

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q    <= 1'b0;
      v_valid_q    <= 1'b0;
      job_valid_q  <= 1'b0;
      pend_q       <= '0;
      invalid_q    <= '0;
      short_fill_q <= 1'b0;
      last_core_q  <= 1'b1;
    end else begin
      if (pick) begin
        m_valid_q   <= 1'b1;
        last_core_q <= pick_core;
      end else if (m_advance || flush_i) begin
        m_valid_q <= 1'b0;
      end

      if (m_advance) begin
        v_valid_q <= 1'b1;
      end else if (v_leave || flush_i) begin
        v_valid_q <= 1'b0;
      end

      if (offer_o) begin
        job_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end

      if (start_i) begin
        for (int unsigned c = 0; c < NUM_CAND; c++) begin
          pend_q[c]    <= start_cfg_i.cands[c].size_mask & ~start_bad[c];
          invalid_q[c] <= |(start_cfg_i.cands[c].size_mask & start_bad[c]);
        end
        short_fill_q <= 1'b0;
      end else if (v_leave) begin
        for (int unsigned c = 0; c < NUM_CAND; c++) begin
          if (v_cover_q[c]) begin
            pend_q[c][v_size_q] <= 1'b0;
          end
        end
        if (v_drop) begin
          invalid_q    <= invalid_q | v_cover_q;
          short_fill_q <= 1'b1;
        end
      end
    end
  end

  // Occasion configuration and stage data
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      run_cands_q     <= start_cfg_i.cands;
      run_sizes_q     <= start_cfg_i.sizes;
      run_cce_llrs_q  <= start_cfg_i.cce_llrs;
      run_rntis_q     <= start_cfg_i.rntis;
      run_threshold_q <= start_cfg_i.scan_threshold;
      fill_len_q      <= start_fill_len_i;
      al_rows_q       <= start_al_rows;
    end

    if (pick) begin
      m_row_q  <= pick_core ? back_row : front_row;
      m_size_q <= pick_core ? back_size : front_size;
      m_core_q <= pick_core;
    end

    if (m_advance) begin
      v_cover_q     <= m_cover;
      v_size_q      <= m_size_q;
      v_core_q      <= m_core_q;
      v_first_cce_q <= m_first_cce;
      v_al_log2_q   <= m_al_log2;
      v_a_q         <= run_sizes_q[m_size_q];
      v_e_q         <= E_W'(run_cce_llrs_q) << m_al_log2;
      v_llr_start_q <= m_llr_start;
    end

    if (offer_o) begin
      job_q.occasion  <= run_occasion_i;
      job_q.cand      <= CAND_W'(encode(v_lowest));
      job_q.merged    <= v_cover_q;
      job_q.al_log2   <= v_al_log2_q;
      job_q.first_cce <= v_first_cce_q;
      job_q.size_idx  <= v_size_q;
      job_q.a         <= v_a_q;
      job_q.e         <= v_e_q;
      job_q.llr_start <= v_llr_start_q;
      job_q.buffer    <= run_buffer_i;
      job_q.core      <= v_core_q;
      job_q.rntis     <= run_rntis_q;
      job_q.threshold <= run_threshold_q;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // ==========================================================================
  // Credits
  // ==========================================================================

  // A credit is taken at the pick and comes back with the core's channel
  // buffer release, or at once when the job is dropped before hand-over.
  logic [NUM_CORES-1:0][CreditSumW-1:0] credit_next;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      credit_next[core] = CreditSumW'(credit_q[core]) + CreditSumW'(chan_release_i[core]);
      if (flush_i && m_valid_q && m_core_q == CORE_W'(core)) begin
        credit_next[core] += CreditSumW'(1);
      end
      if (v_valid_q && v_core_q == CORE_W'(core) && (flush_i || v_drop)) begin
        credit_next[core] += CreditSumW'(1);
      end
      if (pick && pick_core == core[0]) begin
        credit_next[core] -= CreditSumW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        credit_q[core] <= CreditW'(Credits);
      end
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        credit_q[core] <= CreditW'(credit_next[core]);
      end
    end
  end

  // ==========================================================================
  // Occasion state
  // ==========================================================================

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      skipped_o[c] = |pend_q[c];
    end
  end

  assign remaining_o    = (|pend_q) || m_valid_q || v_valid_q;
  assign skipped_jobs_o = count_jobs(pend_q);
  assign invalid_o      = invalid_q;
  assign short_fill_o   = short_fill_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_STABLE(JobStable, job_valid_o, job_ready_i, job_o)
  `BNG_ASSERT_KNOWN(JobValidKnown, job_valid_o)
  `BNG_ASSERT(StartWithEmptyPipe, start_i |-> (flush_i || (!m_valid_q && !v_valid_q)))
  `BNG_ASSERT(CoverIncludesPick, m_valid_q |-> (m_cover & m_row_q) == m_row_q)
  `BNG_ASSERT(JobCandLowest, job_valid_o |-> (lowest_bit(job_o.merged
                             ) == (NUM_CAND'(1) << job_o.cand)))

`ifdef BNG_ASSERT_ON
  logic [NUM_CAND-1:0] v_pending;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      v_pending[c] = pend_q[c][v_size_q];
    end
  end

  `BNG_ASSERT(CoverPending, v_valid_q |-> ((v_cover_q & ~v_pending) == '0))
`endif

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_credit_checks
    `BNG_ASSERT(CreditInRange, credit_next[core] <= CreditSumW'(Credits))
    `BNG_ASSERT(ReleaseWithCreditOut, chan_release_i[core] |-> (credit_q[core] < CreditW'(Credits)))
  end

endmodule

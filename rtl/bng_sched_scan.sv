// ============================================================================
// bng_sched_scan.sv : scan build position enumerator and dispatch
// ============================================================================

`include "bng_assert.svh"

module bng_sched_scan
  import bng_pkg::*;
#(
    parameter int unsigned JobCountW = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Occasion start and stop
    input logic                              start_i,
    // The candidate table and RNTIs of the configuration serve the ue build only
    /* verilator lint_off UNUSEDSIGNAL */
    input occ_config_t                       start_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input scan_pos_t                         start_first_i,
    input logic                              start_empty_i,
    input logic        [      JobCountW-1:0] start_left_i,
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
    output logic                      remaining_o,
    output logic      [JobCountW-1:0] skipped_o,
    output logic      [JobCountW-1:0] invalid_o,
    output scan_pos_t                 next_o,
    output logic                      limit_o,
    output logic                      short_fill_o
);

  localparam int unsigned CreditW = 2;
  localparam int unsigned Credits = 2;
  localparam int unsigned CreditSumW = CreditW + 1;
  localparam int unsigned IssuedW = $clog2(SCAN_JOBS + 1);
  localparam int unsigned EndLlrW = STORE_LLR_IDX_W + 1;
  localparam int unsigned KeyW = $bits(scan_pos_t);

  // Tables indexed by AL log2 are padded to every code of the field, so that
  // the unused codes read 0 instead of an undefined value
  localparam int unsigned AlCodes = 2 ** AL_LOG2_W;

  // First position of the scan order: AL 16, CCE 0, size 0
  localparam scan_pos_t ScanFirst = '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Scan order key: AL descending, then CCE and size ascending
  function automatic logic [KeyW-1:0] order_key(scan_pos_t pos);
    return {~pos.al_log2, pos.cce, pos.size_idx};
  endfunction

  // ==========================================================================
  // Occasion tables, captured at the start
  // ==========================================================================

  logic [      NUM_SIZES-1:0]                size_mask_q;
  logic [     SIZE_IDX_W-1:0]                first_size_q;
  logic [        AlCodes-1:0]                al_room_q;
  logic [        AlCodes-1:0][    CCE_W-1:0] last_cce_q;
  logic [        AlCodes-1:0][      E_W-1:0] e_q;
  logic [        AlCodes-1:0][NUM_SIZES-1:0] e_ok_q;
  logic [      NUM_SIZES-1:0][      A_W-1:0] sizes_q;
  logic [STORE_LLR_IDX_W-1:0]                fill_len_q;
  logic [       MARGIN_W-2:0]                threshold_q;

  logic [        AlCodes-1:0]                start_al_room;
  logic [        AlCodes-1:0][    CCE_W-1:0] start_last_cce;
  logic [        AlCodes-1:0][      E_W-1:0] start_e;
  logic [        AlCodes-1:0][NUM_SIZES-1:0] start_e_ok;
  logic [        EndLlrW-1:0]                start_llr;

  always_comb begin
    start_al_room  = '0;
    start_last_cce = '0;
    start_e        = '0;
    start_e_ok     = '0;
    for (int unsigned al = 0; al < NUM_AL; al++) begin
      logic [CCE_W-1:0] starts;
      starts = start_cfg_i.n_cce >> al;
      start_al_room[al] = start_cfg_i.scan_al_mask[al] && starts != '0;
      start_last_cce[al] = (starts - CCE_W'(1)) << al;
      start_e[al] = E_W'(start_cfg_i.cce_llrs) << al;
      for (int unsigned s = 0; s < NUM_SIZES; s++) begin
        start_e_ok[al][s] = start_e[al] >= E_W'(start_cfg_i.sizes[s]) + E_W'(CRC_LEN);
      end
    end
  end

  assign start_llr = EndLlrW'(start_first_i.cce) * EndLlrW'(start_cfg_i.cce_llrs);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      size_mask_q  <= start_cfg_i.scan_size_mask;
      first_size_q <= lowest_size(start_cfg_i.scan_size_mask);
      al_room_q    <= start_al_room;
      last_cce_q   <= start_last_cce;
      e_q          <= start_e;
      e_ok_q       <= start_e_ok;
      sizes_q      <= start_cfg_i.sizes;
      fill_len_q   <= start_fill_len_i;
      threshold_q  <= start_cfg_i.scan_threshold;
    end
  end

  // ==========================================================================
  // Stage C: cursor and next position
  // ==========================================================================

  logic                      cur_valid_q;
  scan_pos_t                 cur_pos_q;
  logic      [  EndLlrW-1:0] cur_llr_q;

  logic      [      E_W-1:0] cur_e;
  logic      [  EndLlrW-1:0] cur_end;
  logic                      cur_invalid;
  logic                      cur_short;
  logic      [NUM_SIZES-1:0] sizes_after;
  logic      [   NUM_AL-1:0] lower_als;
  logic                      cur_last;
  scan_pos_t                 next_pos;
  logic      [  EndLlrW-1:0] next_llr;
  logic                      next_valid;

  assign cur_e = e_q[cur_pos_q.al_log2];
  assign cur_end = cur_llr_q + EndLlrW'(cur_e);
  assign cur_short = cur_end > EndLlrW'(fill_len_q);
  assign cur_invalid = !e_ok_q[cur_pos_q.al_log2][cur_pos_q.size_idx] || cur_short;
  assign cur_last = cur_pos_q.cce == last_cce_q[cur_pos_q.al_log2];

  always_comb begin
    for (int unsigned s = 0; s < NUM_SIZES; s++) begin
      sizes_after[s] = size_mask_q[s] && SIZE_IDX_W'(s) > cur_pos_q.size_idx;
    end
    for (int unsigned al = 0; al < NUM_AL; al++) begin
      lower_als[al] = al_room_q[al] && AL_LOG2_W'(al) < cur_pos_q.al_log2;
    end

    // Next size, next start CCE, or the first position of the next lower AL
    next_valid = 1'b1;
    next_pos   = cur_pos_q;
    next_llr   = cur_llr_q;
    if (sizes_after != '0) begin
      next_pos.size_idx = lowest_size(sizes_after);
    end else if (!cur_last) begin
      next_pos.cce      = cur_pos_q.cce + (CCE_W'(1) << cur_pos_q.al_log2);
      next_pos.size_idx = first_size_q;
      next_llr          = cur_end;
    end else if (lower_als != '0) begin
      next_pos.al_log2  = highest_al(lower_als);
      next_pos.cce      = '0;
      next_pos.size_idx = first_size_q;
      next_llr          = '0;
    end else begin
      next_valid = 1'b0;
    end
  end

  // ==========================================================================
  // Stage V: validity, limit and hand-over
  // ==========================================================================

  logic                                         v_valid_q;
  scan_pos_t                                    v_pos_q;
  logic      [STORE_LLR_IDX_W-1:0]              v_llr_q;
  logic      [            E_W-1:0]              v_e_q;
  logic      [            A_W-1:0]              v_a_q;
  logic                                         v_invalid_q;
  logic                                         v_short_q;

  logic                                         job_valid_q;
  job_t                                         job_q;

  logic      [        IssuedW-1:0]              issued_q;
  logic      [      JobCountW-1:0]              left_q;
  logic      [      JobCountW-1:0]              invalid_q;
  logic                                         limit_q;
  logic                                         short_fill_q;

  logic      [      NUM_CORES-1:0][CreditW-1:0] credit_q;
  logic      [      NUM_CORES-1:0]              can_take;
  logic                                         pick_core;

  logic                                         run;
  logic                                         at_limit;
  logic                                         v_drop;
  logic                                         v_leave;
  logic                                         out_free;
  logic                                         advance;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      can_take[core] = credit_q[core] != '0;
    end
  end

  // The core with more free channel buffers takes the job, core 0 on a tie
  assign pick_core = can_take[NUM_CORES-1] && (!can_take[0] || credit_q[NUM_CORES-1] > credit_q[0]);

  assign run = issue_i && !flush_i && !start_i && !limit_q;
  assign at_limit = v_valid_q && issued_q == IssuedW'(SCAN_JOBS);
  assign out_free = !job_valid_q || job_ready_i;
  assign v_drop = run && v_valid_q && !at_limit && v_invalid_q;
  assign offer_o = run && v_valid_q && !at_limit && !v_invalid_q && out_free && (|can_take);
  assign v_leave = v_drop || offer_o;
  assign advance = run && cur_valid_q && (!v_valid_q || v_leave);

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      v_valid_q    <= 1'b0;
      job_valid_q  <= 1'b0;
      issued_q     <= '0;
      left_q       <= '0;
      invalid_q    <= '0;
      limit_q      <= 1'b0;
      short_fill_q <= 1'b0;
    end else begin
      if (start_i) begin
        cur_valid_q  <= !start_empty_i;
        v_valid_q    <= 1'b0;
        issued_q     <= '0;
        left_q       <= start_left_i;
        invalid_q    <= '0;
        limit_q      <= 1'b0;
        short_fill_q <= 1'b0;
      end else begin
        if (advance) begin
          cur_valid_q <= next_valid;
        end

        if (advance) begin
          v_valid_q <= 1'b1;
        end else if (v_leave) begin
          v_valid_q <= 1'b0;
        end

        if (offer_o) begin
          issued_q <= issued_q + IssuedW'(1);
        end
        if (v_leave) begin
          left_q <= left_q - JobCountW'(1);
        end
        if (v_drop) begin
          invalid_q <= invalid_q + JobCountW'(1);
          if (v_short_q) begin
            short_fill_q <= 1'b1;
          end
        end
        if (run && at_limit) begin
          limit_q <= 1'b1;
        end
      end

      if (offer_o) begin
        job_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // Position and stage data
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cur_pos_q <= start_first_i;
      cur_llr_q <= start_llr;
    end else if (advance) begin
      cur_pos_q <= next_pos;
      cur_llr_q <= next_llr;
    end

    if (advance) begin
      v_pos_q     <= cur_pos_q;
      v_llr_q     <= STORE_LLR_IDX_W'(cur_llr_q);
      v_e_q       <= cur_e;
      v_a_q       <= sizes_q[cur_pos_q.size_idx];
      v_invalid_q <= cur_invalid;
      v_short_q   <= cur_short && e_ok_q[cur_pos_q.al_log2][cur_pos_q.size_idx];
    end

    if (offer_o) begin
      job_q.occasion  <= run_occasion_i;
      job_q.cand      <= issued_q;
      job_q.merged    <= '0;
      job_q.al_log2   <= v_pos_q.al_log2;
      job_q.first_cce <= v_pos_q.cce;
      job_q.size_idx  <= v_pos_q.size_idx;
      job_q.a         <= v_a_q;
      job_q.e         <= v_e_q;
      job_q.llr_start <= v_llr_q;
      job_q.buffer    <= run_buffer_i;
      job_q.core      <= pick_core;
      job_q.rntis     <= '0;
      job_q.threshold <= threshold_q;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // ==========================================================================
  // Credits
  // ==========================================================================

  // A credit is taken at the offer and returns with the core's channel
  // buffer release.
  logic [NUM_CORES-1:0][CreditSumW-1:0] credit_next;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      credit_next[core] = CreditSumW'(credit_q[core]) + CreditSumW'(chan_release_i[core]);
      if (offer_o && pick_core == core[0]) begin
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

  // Positions searched always form a prefix of the order, so the earliest
  // position still held is where a continuation starts.
  always_comb begin
    if (v_valid_q) begin
      next_o = v_pos_q;
    end else if (cur_valid_q) begin
      next_o = cur_pos_q;
    end else begin
      next_o = ScanFirst;
    end
  end

  assign remaining_o  = !limit_q && (cur_valid_q || v_valid_q);
  assign skipped_o    = left_q;
  assign invalid_o    = invalid_q;
  assign limit_o      = limit_q;
  assign short_fill_o = short_fill_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_STABLE(JobStable, job_valid_o, job_ready_i, job_o)
  `BNG_ASSERT_KNOWN(JobValidKnown, job_valid_o)
  `BNG_ASSERT_KNOWN(StateKnown, {cur_valid_q, v_valid_q, limit_q, remaining_o})
  `BNG_ASSERT(IssuedInRange, issued_q <= IssuedW'(SCAN_JOBS))
  `BNG_ASSERT(LeftNoUnderflow, v_leave |-> left_q != '0)
  `BNG_ASSERT(DoneMeansNoneLeft, (!cur_valid_q && !v_valid_q) |-> left_q == '0)
  `BNG_ASSERT(LimitHoldsPosition, limit_q |-> v_valid_q)
  `BNG_ASSERT(OrderIncreases, (advance && next_valid) |-> order_key(next_pos) > order_key(cur_pos_q
                              ))
  `BNG_ASSERT(JobNotMerged, job_valid_o |-> job_o.merged == '0)

`ifdef BNG_ASSERT_ON
  // Every position held by the cursor is a start position of the order
  logic cur_aligned;

  assign cur_aligned = (cur_pos_q.cce & ((CCE_W'(1) << cur_pos_q.al_log2) - CCE_W'(1))) == '0;

  `BNG_ASSERT(
      CursorInOrder,
      cur_valid_q |-> (al_room_q[cur_pos_q.al_log2] && size_mask_q[cur_pos_q.size_idx] && cur_aligned && cur_pos_q.cce <= last_cce_q[cur_pos_q.al_log2]))
`endif

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_credit_checks
    `BNG_ASSERT(CreditInRange, credit_next[core] <= CreditSumW'(Credits))
    `BNG_ASSERT(ReleaseWithCreditOut, chan_release_i[core] |-> (credit_q[core] < CreditW'(Credits)))
  end

endmodule

// ============================================================================
// bng_ratrec.sv : rate recovery and code set-up for both cores
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec
  import bng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scheduler
    input  logic                job_valid_i,
    input  job_t                job_i,
    output logic                job_ready_o,
    output logic [NUM_BUFS-1:0] rr_reading_o,
    output logic                rr_idle_o,

    // CCE store read port
    output logic                           store_rd_o,
    output logic                           store_rd_buffer_o,
    output logic        [STORE_ADDR_W-1:0] store_rd_addr_o,
    input  store_word_t                    store_rd_data_i,

    // Channel buffer load, strobes per core
    output logic       [  NUM_CORES-1:0] load_start_o,
    output core_job_t                    load_job_o,
    output logic       [  NUM_CORES-1:0] chan_we_o,
    output logic       [CHAN_ADDR_W-1:0] chan_addr_o,
    output chan_word_t                   chan_data_o,
    output logic       [  NUM_CORES-1:0] load_done_o,
    output logic       [      N_MAX-1:0] frozen_o
);

  localparam int unsigned ReadsW = E_W - LOG_WORD_LLRS;

  // ==========================================================================
  // Job intake and code parameters
  // ==========================================================================

  logic                          setup_held;
  logic                          setup_held_buffer;
  logic                          setup_valid;
  logic                          setup_take;
  core_job_t                     setup_job;
  logic      [ STORE_ADDR_W-1:0] setup_base_addr;
  logic      [LOG_WORD_LLRS-1:0] setup_base_shift;
  logic      [       ReadsW-1:0] setup_reads;
  logic      [  CBUF_ADDR_W-1:0] setup_first_word;
  logic      [        POS_W-1:0] setup_punct_len;
  logic      [        POS_W-1:0] setup_prefix_len;

  bng_ratrec_code u_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (job_valid_i),
      .job_i        (job_i),
      .job_ready_o  (job_ready_o),
      .held_o       (setup_held),
      .held_buffer_o(setup_held_buffer),
      .setup_valid_o(setup_valid),
      .setup_take_i (setup_take),
      .setup_job_o  (setup_job),
      .base_addr_o  (setup_base_addr),
      .base_shift_o (setup_base_shift),
      .reads_o      (setup_reads),
      .first_word_o (setup_first_word),
      .punct_len_o  (setup_punct_len),
      .prefix_len_o (setup_prefix_len)
  );

  // ==========================================================================
  // Combining job
  // ==========================================================================

  // One job owns the combining buffer from its first read until its last
  // channel word is picked. Its context also serves the write-out, which
  // ends one cycle after that pick, before the next job can change it.
  logic                  comb_busy_q;
  logic                  launch_q;
  core_job_t             comb_job_q;
  logic      [POS_W-1:0] comb_punct_len_q;
  logic      [POS_W-1:0] comb_prefix_len_q;

  logic                  read_start;
  logic                  pick;
  logic                  pick_last;
  logic                  last_pick;
  logic                  frozen_busy;

  assign last_pick = pick && pick_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_busy_q <= 1'b0;
      launch_q    <= 1'b0;
    end else begin
      launch_q <= read_start;
      if (read_start) begin
        comb_busy_q <= 1'b1;
      end else if (last_pick) begin
        comb_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      comb_job_q        <= setup_job;
      comb_punct_len_q  <= setup_punct_len;
      comb_prefix_len_q <= setup_prefix_len;
    end
  end

  // ==========================================================================
  // Store reads
  // ==========================================================================

  logic                     rd_active_q;
  logic                     rd_first_q;
  logic                     rd_buffer_q;
  logic [ STORE_ADDR_W-1:0] rd_addr_q;
  logic [       ReadsW-1:0] rd_left_q;
  logic [LOG_WORD_LLRS-1:0] rd_shift_q;
  logic [          E_W-1:0] rd_span_q;
  logic [  CBUF_ADDR_W-1:0] rd_word_q;
  logic [  CBUF_ADDR_W-1:0] rd_wrap_q;
  logic                     rd_repeat_q;
  logic                     rd_first_pass_q;
  logic [    CBUF_ADDR_W:0] rd_pass_words_q;
  logic                     rd_last;
  logic                     rd_final;
  logic [    WORD_LLRS-1:0] rd_mask;

  assign rd_last    = rd_active_q && (rd_left_q == ReadsW'(1));
  assign read_start = setup_valid && !comb_busy_q;
  assign setup_take = read_start;

  // Each word's last combining write is final. Under repetition these are
  // the last N/8 words read, otherwise every word is read once.
  assign rd_final   = !rd_repeat_q || (rd_left_q <= ReadsW'(rd_pass_words_q));

  // Lanes past the last LLR add nothing in the last word of a repetition
  for (genvar j = 0; j < WORD_LLRS; j++) begin : gen_mask
    assign rd_mask[j] = (E_W'(j) < rd_span_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q     <= 1'b0;
      rd_first_q      <= 1'b0;
      rd_buffer_q     <= 1'b0;
      rd_addr_q       <= '0;
      rd_left_q       <= '0;
      rd_shift_q      <= '0;
      rd_span_q       <= '0;
      rd_word_q       <= '0;
      rd_wrap_q       <= '0;
      rd_repeat_q     <= 1'b0;
      rd_first_pass_q <= 1'b0;
      rd_pass_words_q <= '0;
    end else if (read_start) begin
      rd_active_q <= 1'b1;
      rd_first_q <= 1'b1;
      rd_buffer_q <= setup_job.job.buffer;
      rd_addr_q <= setup_base_addr;
      rd_left_q <= setup_reads;
      rd_shift_q <= setup_base_shift;
      rd_span_q <= setup_job.job.e;
      rd_word_q <= (setup_job.code.mode == MODE_PUNCTURE) ? setup_first_word : '0;
      rd_wrap_q <= {CBUF_ADDR_W{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - setup_job.code.n_log2);
      rd_repeat_q <= (setup_job.code.mode == MODE_REPEAT);
      rd_first_pass_q <= 1'b1;
      rd_pass_words_q <= (CBUF_ADDR_W + 1)'(CBUF_WORDS) >>
          (LOG_N_W'(LOG_N_MAX) - setup_job.code.n_log2);
    end else if (rd_active_q) begin
      rd_active_q <= !rd_last;
      rd_first_q  <= 1'b0;
      rd_addr_q   <= rd_addr_q + STORE_ADDR_W'(1);
      rd_left_q   <= rd_left_q - ReadsW'(1);
      if (!rd_first_q) begin
        rd_span_q <= rd_span_q - E_W'(WORD_LLRS);
        if (rd_word_q == rd_wrap_q) begin
          rd_word_q       <= '0;
          rd_first_pass_q <= 1'b0;
        end else begin
          rd_word_q <= rd_word_q + CBUF_ADDR_W'(1);
        end
      end
    end
  end

  assign store_rd_o        = rd_active_q;
  assign store_rd_buffer_o = rd_buffer_q;
  assign store_rd_addr_o   = rd_addr_q;

  // ==========================================================================
  // Realignment
  // ==========================================================================

  // Read r completes output word r - 1 from the previous word and its own.
  // Read 0 only primes the previous word.
  logic                            data_valid_q;
  logic                            data_out_q;
  logic                            data_buffer_q;
  logic        [LOG_WORD_LLRS-1:0] data_shift_q;
  logic        [  CBUF_ADDR_W-1:0] data_word_q;
  logic        [    WORD_LLRS-1:0] data_mask_q;
  logic                            data_add_q;
  logic                            data_final_q;
  store_word_t                     prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      data_out_q    <= 1'b0;
      data_buffer_q <= 1'b0;
      data_shift_q  <= '0;
      data_word_q   <= '0;
      data_mask_q   <= '0;
      data_add_q    <= 1'b0;
      data_final_q  <= 1'b0;
    end else begin
      data_valid_q <= rd_active_q;
      if (rd_active_q) begin
        data_out_q    <= !rd_first_q;
        data_buffer_q <= rd_buffer_q;
        data_shift_q  <= rd_shift_q;
        data_word_q   <= rd_word_q;
        data_mask_q   <= rd_mask;
        data_add_q    <= rd_repeat_q && !rd_first_pass_q;
        data_final_q  <= rd_final;
      end
    end
  end

  logic        [2*WORD_LLRS-1:0][STORE_LLR_W-1:0] joined;
  store_word_t                                    aligned;

  assign joined = {store_rd_data_i, prev_q};

  always_comb begin
    for (int j = 0; j < WORD_LLRS; j++) begin
      aligned[j] = joined[int'(data_shift_q)+j];
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      prev_q <= store_rd_data_i;
    end
  end

  // ==========================================================================
  // Combining
  // ==========================================================================

  logic                          cb_valid_q;
  logic        [CBUF_ADDR_W-1:0] cb_word_q;
  logic        [  WORD_LLRS-1:0] cb_mask_q;
  logic                          cb_add_q;
  logic                          cb_final_q;
  store_word_t                   cb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_valid_q <= 1'b0;
      cb_word_q  <= '0;
      cb_mask_q  <= '0;
      cb_add_q   <= 1'b0;
      cb_final_q <= 1'b0;
    end else begin
      cb_valid_q <= data_valid_q && data_out_q;
      if (data_valid_q && data_out_q) begin
        cb_word_q  <= data_word_q;
        cb_mask_q  <= data_mask_q;
        cb_add_q   <= data_add_q;
        cb_final_q <= data_final_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q && data_out_q) begin
      cb_data_q <= aligned;
    end
  end

  cbuf_word_t [CBUF_WORDS-1:0] comb_words;

  bng_ratrec_combine u_combine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .comb_valid_i(cb_valid_q),
      .comb_index_i(cb_word_q),
      .comb_add_i  (cb_add_q),
      .comb_mask_i (cb_mask_q),
      .comb_data_i (cb_data_q),
      .words_o     (comb_words)
  );

  // ==========================================================================
  // Write-out
  // ==========================================================================

  logic       [  CBUF_ADDR_W:0] start_end_word;
  logic       [        POS_W:0] comb_max_from;
  logic                         out_valid;
  logic                         out_last;
  logic       [CHAN_ADDR_W-1:0] out_addr;
  chan_word_t                   out_word;

  // A shortened job touches one word per read after the priming read
  always_comb begin
    if (setup_job.code.mode == MODE_SHORTEN) begin
      start_end_word = (CBUF_ADDR_W + 1)'(setup_reads - ReadsW'(1));
    end else begin
      start_end_word = (CBUF_ADDR_W + 1)'(CBUF_WORDS);
    end
  end

  // Punctured positions read 0 and shortened positions +127
  assign comb_max_from = (comb_job_q.code.mode == MODE_SHORTEN) ? (POS_W + 1)'(comb_job_q.job.e)
                                                               : (POS_W + 1)'(N_MAX);

  bng_ratrec_deint u_deint (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (read_start),
      .first_word_i (setup_first_word),
      .end_word_i   (start_end_word),
      .n_log2_i     (comb_job_q.code.n_log2),
      .zero_below_i (comb_punct_len_q),
      .max_from_i   (comb_max_from),
      .final_i      (cb_valid_q && cb_final_q),
      .final_index_i(cb_word_q),
      .enable_i     (comb_busy_q),
      .last_enable_i(!launch_q && !frozen_busy),
      .pick_o       (pick),
      .pick_last_o  (pick_last),
      .words_i      (comb_words),
      .valid_o      (out_valid),
      .last_o       (out_last),
      .addr_o       (out_addr),
      .data_o       (out_word)
  );

  // Started in the cycle after the read start, in which the previous job's
  // load_done_o can still fall and must see that job's mask
  bng_ratrec_frozen u_frozen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (launch_q),
      .n_log2_i    (comb_job_q.code.n_log2),
      .k_i         (comb_job_q.code.k),
      .mode_i      (comb_job_q.code.mode),
      .punct_len_i (comb_punct_len_q),
      .prefix_len_i(comb_prefix_len_q),
      .e_i         (comb_job_q.job.e),
      .busy_o      (frozen_busy),
      .frozen_o    (frozen_o)
  );

  // ==========================================================================
  // Core outputs
  // ==========================================================================

  logic       [  NUM_CORES-1:0] comb_core;
  logic       [  NUM_CORES-1:0] load_start_q;
  logic       [  NUM_CORES-1:0] chan_we_q;
  logic       [CHAN_ADDR_W-1:0] chan_addr_q;
  chan_word_t                   chan_data_q;
  logic       [  NUM_CORES-1:0] load_done_q;

  always_comb begin
    comb_core = '0;
    comb_core[comb_job_q.job.core] = 1'b1;
  end

  // load_start_o comes two cycles after the read start and the previous
  // load_done_o at most one, so the two never meet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_start_q <= '0;
      chan_we_q    <= '0;
      chan_addr_q  <= '0;
      load_done_q  <= '0;
    end else begin
      load_start_q <= launch_q ? comb_core : '0;
      chan_we_q    <= out_valid ? comb_core : '0;
      load_done_q  <= (out_valid && out_last) ? comb_core : '0;
      if (out_valid) begin
        chan_addr_q <= out_addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      chan_data_q <= out_word;
    end
  end

  assign load_start_o = load_start_q;
  assign load_job_o   = comb_job_q;
  assign chan_we_o    = chan_we_q;
  assign chan_addr_o  = chan_addr_q;
  assign chan_data_o  = chan_data_q;
  assign load_done_o  = load_done_q;

  // ==========================================================================
  // Status to the scheduler
  // ==========================================================================

  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_reading
    assign rr_reading_o[b] = (setup_held && (setup_held_buffer == 1'(b))) ||
                             (rd_active_q && (rd_buffer_q == 1'(b))) ||
                             (data_valid_q && (data_buffer_q == 1'(b)));
  end

  assign rr_idle_o = !setup_held && !comb_busy_q && !out_valid && (load_done_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_KNOWN(ReadyKnown, job_ready_o)
  `BNG_ASSERT_KNOWN(IdleKnown, rr_idle_o)
  `BNG_ASSERT_KNOWN(ReadingKnown, rr_reading_o)
  `BNG_ASSERT_KNOWN(StoreReadKnown, store_rd_o)
  `BNG_ASSERT_KNOWN(StrobesKnown, {load_start_o, chan_we_o, load_done_o})
  `BNG_ASSERT_ONEHOT0(StartOneCore, load_start_o)
  `BNG_ASSERT_ONEHOT0(WriteOneCore, chan_we_o)
  `BNG_ASSERT_ONEHOT0(DoneOneCore, load_done_o)
  `BNG_ASSERT(StartApart, (load_start_o != '0) |-> (chan_we_o == '0) && (load_done_o == '0))
  `BNG_ASSERT(DoneWithLastWrite, (load_done_o != '0) |-> (chan_we_o == load_done_o))
  `BNG_ASSERT(ReadsOwnJob, store_rd_o |-> comb_busy_q && (rd_buffer_q == comb_job_q.job.buffer))
  `BNG_ASSERT(CombineInJob, cb_valid_q |-> comb_busy_q)
  `BNG_ASSERT(LastPickAfterCombine, last_pick |-> !rd_active_q && !data_valid_q && !cb_valid_q)
  `BNG_ASSERT(JobHeldForLoadStart, launch_q |=> $stable(comb_job_q))
  `BNG_ASSERT(FrozenReady, last_pick |-> !frozen_busy && !launch_q)
  // Positions at and above N stay frozen, so the mask holds exactly K zeros
  `BNG_ASSERT(FrozenCountsK, last_pick |-> (N_MAX - $countones(frozen_o)
                             == int'(comb_job_q.code.k)))
  `BNG_ASSERT(FrozenHeldAtDone, (load_done_o != '0) |-> $stable(frozen_o) && !frozen_busy)
  `BNG_ASSERT(IdleMeansReady, (rr_idle_o && $past(rst_ni)) |-> job_ready_o)

`ifdef BNG_ASSERT_ON
  // Each core sees load_start_o, its words, then load_done_o
  logic [NUM_CORES-1:0] loading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= '0;
    end else begin
      loading_q <= (loading_q | load_start_o) & ~load_done_o;
    end
  end
`endif

  `BNG_ASSERT(StartOutsideLoad, (load_start_o & loading_q) == '0)
  `BNG_ASSERT(WriteInsideLoad, (chan_we_o & ~loading_q) == '0)

  `BNG_COVER(CoverBackToBack, read_start && launch_q == 1'b0 && $past(last_pick))
  `BNG_COVER(CoverStartDuringDone, launch_q && (load_done_q != '0))

endmodule

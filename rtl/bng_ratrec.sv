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

  localparam int unsigned ReadsW = E_W - 3;

  // ==========================================================================
  // Job intake and code parameters
  // ==========================================================================

  logic                         setup_held;
  logic                         setup_held_buffer;
  logic                         setup_valid;
  logic                         setup_take;
  core_job_t                    setup_job;
  logic      [STORE_ADDR_W-1:0] setup_base_addr;
  logic      [             2:0] setup_base_shift;
  logic      [      ReadsW-1:0] setup_reads;
  logic      [ CHAN_ADDR_W-1:0] setup_first_word;
  logic      [       POS_W-1:0] setup_punct_len;
  logic      [       POS_W-1:0] setup_prefix_len;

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

  // One job owns the combining buffer from its first read until the copy
  // into the write-out buffer, so its context also serves the read stage.
  logic                  comb_busy_q;
  logic                  comb_done_q;
  core_job_t             comb_job_q;
  logic      [POS_W-1:0] comb_punct_len_q;
  logic      [POS_W-1:0] comb_prefix_len_q;

  logic                  read_start;
  logic                  copy_fire;
  logic                  last_combined;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_busy_q <= 1'b0;
      comb_done_q <= 1'b0;
    end else begin
      if (read_start) begin
        comb_busy_q <= 1'b1;
      end else if (copy_fire) begin
        comb_busy_q <= 1'b0;
      end

      if (last_combined) begin
        comb_done_q <= 1'b1;
      end else if (copy_fire) begin
        comb_done_q <= 1'b0;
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

  logic                    rd_active_q;
  logic                    rd_first_q;
  logic                    rd_buffer_q;
  logic [STORE_ADDR_W-1:0] rd_addr_q;
  logic [      ReadsW-1:0] rd_left_q;
  logic [             2:0] rd_shift_q;
  logic [         E_W-1:0] rd_span_q;
  logic [ CHAN_ADDR_W-1:0] rd_word_q;
  logic [ CHAN_ADDR_W-1:0] rd_wrap_q;
  logic                    rd_repeat_q;
  logic                    rd_first_pass_q;
  logic                    rd_last;
  logic [   WORD_LLRS-1:0] rd_mask;

  assign rd_last    = rd_active_q && (rd_left_q == ReadsW'(1));
  assign read_start = setup_valid && (!rd_active_q || rd_last) && (!comb_busy_q || copy_fire);
  assign setup_take = read_start;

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
    end else if (read_start) begin
      rd_active_q     <= 1'b1;
      rd_first_q      <= 1'b1;
      rd_buffer_q     <= setup_job.job.buffer;
      rd_addr_q       <= setup_base_addr;
      rd_left_q       <= setup_reads;
      rd_shift_q      <= setup_base_shift;
      rd_span_q       <= setup_job.job.e;
      rd_word_q       <= (setup_job.code.mode == MODE_PUNCTURE) ? setup_first_word : '0;
      rd_wrap_q       <= {CHAN_ADDR_W{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - setup_job.code.n_log2);
      rd_repeat_q     <= (setup_job.code.mode == MODE_REPEAT);
      rd_first_pass_q <= 1'b1;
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
          rd_word_q <= rd_word_q + CHAN_ADDR_W'(1);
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
  logic                          data_valid_q;
  logic                          data_out_q;
  logic                          data_last_q;
  logic                          data_buffer_q;
  logic        [            2:0] data_shift_q;
  logic        [CHAN_ADDR_W-1:0] data_word_q;
  logic        [  WORD_LLRS-1:0] data_mask_q;
  logic                          data_add_q;
  store_word_t                   prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      data_out_q    <= 1'b0;
      data_last_q   <= 1'b0;
      data_buffer_q <= 1'b0;
      data_shift_q  <= '0;
      data_word_q   <= '0;
      data_mask_q   <= '0;
      data_add_q    <= 1'b0;
    end else begin
      data_valid_q <= rd_active_q;
      if (rd_active_q) begin
        data_out_q    <= !rd_first_q;
        data_last_q   <= rd_last;
        data_buffer_q <= rd_buffer_q;
        data_shift_q  <= rd_shift_q;
        data_word_q   <= rd_word_q;
        data_mask_q   <= rd_mask;
        data_add_q    <= rd_repeat_q && !rd_first_pass_q;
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
  logic                          cb_last_q;
  logic        [CHAN_ADDR_W-1:0] cb_word_q;
  logic        [  WORD_LLRS-1:0] cb_mask_q;
  logic                          cb_add_q;
  store_word_t                   cb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_valid_q <= 1'b0;
      cb_last_q  <= 1'b0;
      cb_word_q  <= '0;
      cb_mask_q  <= '0;
      cb_add_q   <= 1'b0;
    end else begin
      cb_valid_q <= data_valid_q && data_out_q;
      if (data_valid_q && data_out_q) begin
        cb_last_q <= data_last_q;
        cb_word_q <= data_word_q;
        cb_mask_q <= data_mask_q;
        cb_add_q  <= data_add_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q && data_out_q) begin
      cb_data_q <= aligned;
    end
  end

  assign last_combined = cb_valid_q && cb_last_q;

  chan_word_t [CHAN_WORDS-1:0] hold_words;

  bng_ratrec_combine u_combine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .comb_valid_i(cb_valid_q),
      .comb_index_i(cb_word_q),
      .comb_add_i  (cb_add_q),
      .comb_mask_i (cb_mask_q),
      .comb_data_i (cb_data_q),
      .copy_i      (copy_fire),
      .words_o     (hold_words)
  );

  // ==========================================================================
  // Write-out
  // ==========================================================================

  typedef enum logic [1:0] {
    OUT_IDLE  = 2'd0,
    OUT_START = 2'd1,
    OUT_WRITE = 2'd2,
    OUT_DONE  = 2'd3
  } out_state_e;

  out_state_e                   out_state_q;
  logic       [CHAN_ADDR_W-1:0] out_addr_q;
  logic       [CHAN_ADDR_W-1:0] out_last_addr;
  core_job_t                    out_job_q;
  logic       [      POS_W-1:0] out_punct_len_q;
  logic       [      POS_W-1:0] out_prefix_len_q;
  logic       [  NUM_CORES-1:0] out_core;
  chan_word_t                   out_word;

  assign copy_fire     = comb_done_q && (out_state_q == OUT_IDLE || out_state_q == OUT_DONE);
  assign out_last_addr = {CHAN_ADDR_W{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - out_job_q.code.n_log2);

  always_comb begin
    out_core = '0;
    out_core[out_job_q.job.core] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
      out_addr_q  <= '0;
    end else begin
      case (out_state_q)
        OUT_START: begin
          out_state_q <= OUT_WRITE;
          out_addr_q  <= '0;
        end
        OUT_WRITE: begin
          out_addr_q <= out_addr_q + CHAN_ADDR_W'(1);
          if (out_addr_q == out_last_addr) begin
            out_state_q <= OUT_DONE;
          end
        end
        default: begin
          out_state_q <= copy_fire ? OUT_START : OUT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_fire) begin
      out_job_q        <= comb_job_q;
      out_punct_len_q  <= comb_punct_len_q;
      out_prefix_len_q <= comb_prefix_len_q;
    end
  end

  // Punctured positions read 0 and shortened positions +127
  logic [POS_W:0] out_max_from;

  assign out_max_from = (out_job_q.code.mode == MODE_SHORTEN) ? (POS_W + 1)'(out_job_q.job.e)
                                                              : (POS_W + 1)'(N_MAX);

  bng_ratrec_deint u_deint (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (out_state_q == OUT_WRITE),
      .n_log2_i    (out_job_q.code.n_log2),
      .addr_i      (out_addr_q),
      .zero_below_i(out_punct_len_q),
      .max_from_i  (out_max_from),
      .words_i     (hold_words),
      .data_o      (out_word)
  );

  logic frozen_busy;

  bng_ratrec_frozen u_frozen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_state_q == OUT_START),
      .n_log2_i    (out_job_q.code.n_log2),
      .k_i         (out_job_q.code.k),
      .mode_i      (out_job_q.code.mode),
      .punct_len_i (out_punct_len_q),
      .prefix_len_i(out_prefix_len_q),
      .e_i         (out_job_q.job.e),
      .busy_o      (frozen_busy),
      .frozen_o    (frozen_o)
  );

  // ==========================================================================
  // Core outputs
  // ==========================================================================

  logic       [  NUM_CORES-1:0] load_start_q;
  logic       [  NUM_CORES-1:0] chan_we_q;
  logic       [CHAN_ADDR_W-1:0] chan_addr_q;
  chan_word_t                   chan_data_q;
  logic       [  NUM_CORES-1:0] load_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_start_q <= '0;
      chan_we_q    <= '0;
      chan_addr_q  <= '0;
      load_done_q  <= '0;
    end else begin
      load_start_q <= (out_state_q == OUT_START) ? out_core : '0;
      chan_we_q    <= (out_state_q == OUT_WRITE) ? out_core : '0;
      load_done_q  <= (out_state_q == OUT_DONE) ? out_core : '0;
      if (out_state_q == OUT_WRITE) begin
        chan_addr_q <= out_addr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_state_q == OUT_WRITE) begin
      chan_data_q <= out_word;
    end
  end

  // load_job_o holds from the copy until the next copy, which comes after
  // load_done_o
  assign load_start_o = load_start_q;
  assign load_job_o   = out_job_q;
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

  assign rr_idle_o = !setup_held && !comb_busy_q && (out_state_q == OUT_IDLE) &&
                     (load_done_q == '0);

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
  `BNG_ASSERT(StrobesApart, $onehot0({|load_start_o, |chan_we_o, |load_done_o}))
  `BNG_ASSERT(ReadingCoversReads, store_rd_o |-> rr_reading_o[store_rd_buffer_o])
  `BNG_ASSERT(ReadsOwnJob, store_rd_o |-> comb_busy_q && (rd_buffer_q == comb_job_q.job.buffer))
  `BNG_ASSERT(CombineInJob, cb_valid_q |-> comb_busy_q && !comb_done_q)
  `BNG_ASSERT(CopyAfterCombine, copy_fire |-> !rd_active_q && !data_valid_q && !cb_valid_q)
  `BNG_ASSERT(FirstWriteAtZero, $past(|load_start_o) |-> ((chan_we_o != '0) && chan_addr_o == '0))
  `BNG_ASSERT(WritesInOrder, ((chan_we_o != '0) && $past(chan_we_o != '0)
                             ) |-> (chan_addr_o == $past(chan_addr_o) + CHAN_ADDR_W'(1)))
  `BNG_ASSERT(
      DoneAfterLastWrite,
      (load_done_o != '0) |-> ($past(chan_we_o)
      == load_done_o) && (chan_addr_o == ({CHAN_ADDR_W{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - $past
      (out_job_q.code.n_log2)))))
  `BNG_ASSERT(FrozenReady, (out_state_q == OUT_DONE) |-> !frozen_busy)
  // Positions at and above N stay frozen, so the mask holds exactly K zeros
  `BNG_ASSERT(FrozenCountsK, (out_state_q == OUT_DONE) |-> (N_MAX - $countones(frozen_o)
                             == int'(out_job_q.code.k)))
  `BNG_ASSERT(IdleMeansReady, (rr_idle_o && $past(rst_ni)) |-> job_ready_o)

  `BNG_COVER(CoverBackToBack, copy_fire && (out_state_q == OUT_DONE))
  `BNG_COVER(CoverStartWhileCopy, read_start && copy_fire)

endmodule

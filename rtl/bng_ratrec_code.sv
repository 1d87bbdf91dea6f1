// ============================================================================
// bng_ratrec_code.sv : job intake and code parameters
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_code
  import bng_pkg::*;
#(
    localparam int unsigned ReadsW = E_W - LOG_WORD_LLRS
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler
    input  logic job_valid_i,
    input  job_t job_i,
    output logic job_ready_o,

    // Slot state
    output logic held_o,
    output logic held_buffer_o,

    // Read stage
    output logic                          setup_valid_o,
    input  logic                          setup_take_i,
    output core_job_t                     setup_job_o,
    output logic      [ STORE_ADDR_W-1:0] base_addr_o,
    output logic      [LOG_WORD_LLRS-1:0] base_shift_o,
    output logic      [       ReadsW-1:0] reads_o,
    output logic      [  CBUF_ADDR_W-1:0] first_word_o,
    output logic      [        POS_W-1:0] punct_len_o,
    output logic      [        POS_W-1:0] prefix_len_o
);

  // ==========================================================================
  // Slot
  // ==========================================================================

  ratrec_slot_e slot_q;
  job_t         job_q;
  logic         out_of_reset_q;

  // No job is taken in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign job_ready_o = out_of_reset_q &&
                       ((slot_q == RATREC_SLOT_EMPTY) || (slot_q == RATREC_SLOT_READY && setup_take_i));
  assign setup_valid_o = (slot_q == RATREC_SLOT_READY);
  assign held_o = (slot_q != RATREC_SLOT_EMPTY);
  assign held_buffer_o = job_q.buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= RATREC_SLOT_EMPTY;
    end else if (job_valid_i && job_ready_o) begin
      slot_q <= RATREC_SLOT_CODE;
    end else begin
      case (slot_q)
        RATREC_SLOT_CODE:   slot_q <= RATREC_SLOT_PARAMS;
        RATREC_SLOT_PARAMS: slot_q <= RATREC_SLOT_READY;
        RATREC_SLOT_READY:  slot_q <= setup_take_i ? RATREC_SLOT_EMPTY : RATREC_SLOT_READY;
        default:            slot_q <= RATREC_SLOT_EMPTY;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q <= job_i;
    end
  end

  // ==========================================================================
  // Mother code length
  // ==========================================================================

  localparam int unsigned WideW = E_W + 4;
  localparam int unsigned StartLlrW = STORE_ADDR_W + LOG_WORD_LLRS;

  function automatic logic [LOG_N_W-1:0] bit_length(input logic [E_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < E_W; i++) begin
      if (value[i]) begin
        bit_length = LOG_N_W'(i + 1);
      end
    end
  endfunction

  logic [    K_W-1:0] k;
  logic [LOG_N_W-1:0] log_e;
  logic [LOG_N_W-1:0] n1;
  logic [LOG_N_W-1:0] n2;
  logic [LOG_N_W-1:0] n_low;
  logic [  WideW-1:0] e_times8;
  logic [  WideW-1:0] e_times9;
  logic [  WideW-1:0] k_times16;
  logic [  WideW-1:0] half_ceiling_times9;
  logic               reduce;

  assign k                   = job_q.a + K_W'(CRC_LEN);
  assign log_e               = bit_length(job_q.e - E_W'(1));

  assign e_times8            = WideW'(job_q.e) << 3;
  assign e_times9            = e_times8 + WideW'(job_q.e);
  assign k_times16           = WideW'(k) << 4;
  assign half_ceiling_times9 = WideW'(9) << (log_e - LOG_N_W'(1));

  // TS 38.212, section 5.3.1: n1 drops by one for a short E at low rate
  assign reduce              = (e_times8 <= half_ceiling_times9) && (k_times16 < e_times9);
  assign n1                  = reduce ? log_e - LOG_N_W'(1) : log_e;
  assign n2                  = bit_length(E_W'(k) - E_W'(1)) + LOG_N_W'(3);

  always_comb begin
    n_low = (n1 < n2) ? n1 : n2;
    if (n_low > LOG_N_W'(LOG_N_MAX)) begin
      n_low = LOG_N_W'(LOG_N_MAX);
    end
    if (n_low < LOG_N_W'(LOG_N_MIN)) begin
      n_low = LOG_N_W'(LOG_N_MIN);
    end
  end

  logic [    K_W-1:0] k_q;
  logic [LOG_N_W-1:0] n_log2_q;

  always_ff @(posedge clk_i) begin
    if (slot_q == RATREC_SLOT_CODE) begin
      k_q      <= k;
      n_log2_q <= n_low;
    end
  end

  // ==========================================================================
  // Mode and read geometry
  // ==========================================================================

  logic     [        WideW-1:0] size;
  logic     [        WideW-1:0] k_q_times16;
  logic     [        WideW-1:0] e_times7;
  rm_mode_e                     mode;
  logic     [        WideW-1:0] missing;
  logic     [        POS_W-1:0] prefix_len;
  logic     [LOG_WORD_LLRS-1:0] lead;
  logic     [    StartLlrW-1:0] start_llr;
  logic     [        WideW-1:0] e_words;

  assign size        = WideW'(1) << n_log2_q;
  assign k_q_times16 = WideW'(k_q) << 4;
  assign e_times7    = e_times8 - WideW'(job_q.e);

  always_comb begin
    if (WideW'(job_q.e) >= size) begin
      mode = MODE_REPEAT;
    end else if (k_q_times16 <= e_times7) begin
      mode = MODE_PUNCTURE;
    end else begin
      mode = MODE_SHORTEN;
    end
  end

  // Puncturing also freezes the first T positions, T = ceil(3N/4 - E/2) for
  // 4E >= 3N and ceil(9N/16 - E/4) otherwise
  assign missing = size - WideW'(job_q.e);

  always_comb begin
    if ((WideW'(job_q.e) << 2) >= (size << 1) + size) begin
      prefix_len = POS_W'(((size << 1) + size - (WideW'(job_q.e) << 1) + WideW'(3)) >> 2);
    end else begin
      prefix_len = POS_W'(((size << 3) + size - (WideW'(job_q.e) << 2) + WideW'(15)) >> 4);
    end
  end

  // Under puncturing the reads start (N - E) mod 8 LLRs early, so that every
  // word read lines up with a word of the circular buffer
  assign lead      = (mode == MODE_PUNCTURE) ? missing[LOG_WORD_LLRS-1:0] : '0;
  assign start_llr = job_q.llr_start[StartLlrW-1:0] - StartLlrW'(lead);
  assign e_words   = (WideW'(job_q.e) + WideW'(WORD_LLRS - 1)) >> LOG_WORD_LLRS;

  core_job_t                     setup_job_q;
  logic      [ STORE_ADDR_W-1:0] base_addr_q;
  logic      [LOG_WORD_LLRS-1:0] base_shift_q;
  logic      [       ReadsW-1:0] reads_q;
  logic      [  CBUF_ADDR_W-1:0] first_word_q;
  logic      [        POS_W-1:0] punct_len_q;
  logic      [        POS_W-1:0] prefix_len_q;

  always_ff @(posedge clk_i) begin
    if (slot_q == RATREC_SLOT_PARAMS) begin
      setup_job_q.job         <= job_q;
      setup_job_q.code.n_log2 <= n_log2_q;
      setup_job_q.code.k      <= k_q;
      setup_job_q.code.mode   <= mode;

      base_addr_q             <= start_llr[StartLlrW-1:LOG_WORD_LLRS];
      base_shift_q            <= start_llr[LOG_WORD_LLRS-1:0];

      if (mode == MODE_PUNCTURE) begin
        first_word_q <= missing[CBUF_ADDR_W+LOG_WORD_LLRS-1:LOG_WORD_LLRS];
        reads_q      <= ReadsW'((size >> LOG_WORD_LLRS) - (missing >> LOG_WORD_LLRS) + WideW'(1));
        punct_len_q  <= missing[POS_W-1:0];
        prefix_len_q <= prefix_len;
      end else begin
        first_word_q <= '0;
        reads_q      <= ReadsW'(e_words + WideW'(1));
        punct_len_q  <= '0;
        prefix_len_q <= '0;
      end
    end
  end

  assign setup_job_o  = setup_job_q;
  assign base_addr_o  = base_addr_q;
  assign base_shift_o = base_shift_q;
  assign reads_o      = reads_q;
  assign first_word_o = first_word_q;
  assign punct_len_o  = punct_len_q;
  assign prefix_len_o = prefix_len_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_IN_RESET(NoJobInReset, !job_ready_o)
  `BNG_ASSERT_STABLE(JobStable, job_valid_i, job_ready_o, job_i)
  `BNG_ASSERT_KNOWN(JobValidKnown, job_valid_i)
  `BNG_ASSERT(JobKnown, job_valid_i |-> !$isunknown(job_i))
  `BNG_ASSERT(
      JobSizes,
      job_valid_i |-> (job_i.a >= A_W'(A_MIN) && job_i.a <= A_W'(A_MAX) && job_i.e <= E_W'(E_MAX) && job_i.e >= E_W'(job_i.a) + E_W'(CRC_LEN)))
  // N = 32 needs K below 21, so with A_MIN = 12 no job reaches it
  `BNG_ASSERT(CodeAtLeast64, (slot_q == RATREC_SLOT_PARAMS) |-> (n_log2_q >= LOG_N_W'(6)))
  `BNG_ASSERT(ReadsFit, setup_valid_o |-> (reads_o <= ReadsW'(E_MAX / WORD_LLRS + 1)))

endmodule

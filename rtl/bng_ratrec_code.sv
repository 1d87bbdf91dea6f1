// ============================================================================
// bng_ratrec_code.sv : job intake and code parameters
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_code
  import bng_pkg::*;
#(
    localparam int unsigned ReadsW = E_W - 3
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
    output logic                         setup_valid_o,
    input  logic                         setup_take_i,
    output core_job_t                    setup_job_o,
    output logic      [STORE_ADDR_W-1:0] base_addr_o,
    output logic      [             2:0] base_shift_o,
    output logic      [      ReadsW-1:0] reads_o,
    output logic      [ CBUF_ADDR_W-1:0] first_word_o,
    output logic      [       POS_W-1:0] punct_len_o,
    output logic      [       POS_W-1:0] prefix_len_o
);

  // ==========================================================================
  // Slot
  // ==========================================================================

  typedef enum logic [1:0] {
    SLOT_EMPTY  = 2'd0,
    SLOT_CODE   = 2'd1,
    SLOT_PARAMS = 2'd2,
    SLOT_READY  = 2'd3
  } slot_e;

  slot_e slot_q;
  job_t  job_q;
  logic  out_of_reset_q;

  // No job is taken in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign job_ready_o = out_of_reset_q &&
                       ((slot_q == SLOT_EMPTY) || (slot_q == SLOT_READY && setup_take_i));
  assign setup_valid_o = (slot_q == SLOT_READY);
  assign held_o = (slot_q != SLOT_EMPTY);
  assign held_buffer_o = job_q.buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SLOT_EMPTY;
    end else if (job_valid_i && job_ready_o) begin
      slot_q <= SLOT_CODE;
    end else begin
      case (slot_q)
        SLOT_CODE:   slot_q <= SLOT_PARAMS;
        SLOT_PARAMS: slot_q <= SLOT_READY;
        SLOT_READY:  slot_q <= setup_take_i ? SLOT_EMPTY : SLOT_READY;
        default:     slot_q <= SLOT_EMPTY;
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
    if (slot_q == SLOT_CODE) begin
      k_q      <= k;
      n_log2_q <= n_low;
    end
  end

  // ==========================================================================
  // Mode and read geometry
  // ==========================================================================

  logic     [       WideW-1:0] size;
  logic     [       WideW-1:0] k_q_times16;
  logic     [       WideW-1:0] e_times7;
  rm_mode_e                    mode;
  logic     [       WideW-1:0] missing;
  logic     [       POS_W-1:0] prefix_len;
  logic     [             2:0] lead;
  logic     [STORE_ADDR_W+2:0] start_llr;
  logic     [       WideW-1:0] e_words;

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
  assign lead      = (mode == MODE_PUNCTURE) ? missing[2:0] : 3'd0;
  assign start_llr = job_q.llr_start[STORE_ADDR_W+2:0] - (STORE_ADDR_W + 3)'(lead);
  assign e_words   = (WideW'(job_q.e) + WideW'(7)) >> 3;

  always_ff @(posedge clk_i) begin
    if (slot_q == SLOT_PARAMS) begin
      setup_job_o.job         <= job_q;
      setup_job_o.code.n_log2 <= n_log2_q;
      setup_job_o.code.k      <= k_q;
      setup_job_o.code.mode   <= mode;

      base_addr_o             <= start_llr[STORE_ADDR_W+2:3];
      base_shift_o            <= start_llr[2:0];

      if (mode == MODE_PUNCTURE) begin
        first_word_o <= missing[CBUF_ADDR_W+2:3];
        reads_o      <= ReadsW'((size >> 3) - (missing >> 3) + WideW'(1));
        punct_len_o  <= missing[POS_W-1:0];
        prefix_len_o <= prefix_len;
      end else begin
        first_word_o <= '0;
        reads_o      <= ReadsW'(e_words + WideW'(1));
        punct_len_o  <= '0;
        prefix_len_o <= '0;
      end
    end
  end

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
  `BNG_ASSERT(CodeAtLeast64, (slot_q == SLOT_PARAMS) |-> (n_log2_q >= LOG_N_W'(6)))
  `BNG_ASSERT(ReadsFit, setup_valid_o |-> (reads_o <= ReadsW'(E_MAX / WORD_LLRS + 1)))

endmodule

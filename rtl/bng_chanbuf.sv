// ============================================================================
// bng_chanbuf.sv : double channel buffer with per-job code set-up
// ============================================================================

`include "bng_assert.svh"

module bng_chanbuf
  import bng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load from rate recovery
    input  logic                         load_start_i,
    input  core_job_t                    load_job_i,
    input  logic                         chan_we_i,
    input  logic       [CHAN_ADDR_W-1:0] chan_addr_i,
    input  chan_word_t                   chan_data_i,
    input  logic                         load_done_i,
    input  logic       [      N_MAX-1:0] frozen_i,
    output logic                         chan_release_o,

    // Decode view
    output logic                         dec_ready_o,
    input  logic                         dec_start_i,
    output llr_t        [     N_MAX-1:0] dec_llr_o,
    output logic        [     N_MAX-1:0] dec_frozen_o,
    output node_label_e [TREE_NODES-1:0] dec_labels_o,
    output core_job_t                    dec_job_o,
    input  logic                         dec_release_i
);

  chanbuf_state_e [NUM_BUFS-1:0] state_q;
  logic                          load_ptr_q;
  logic                          dec_ptr_q;
  logic           [NUM_BUFS-1:0] labels_done_q;
  logic                          label_buf_q;
  logic                          label_start_q;
  logic                          release_q;
  logic                          dec_busy;

  core_job_t                     job_q         [NUM_BUFS];
  logic                          label_done;

  // ==========================================================================
  // Job descriptors
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (load_start_i) begin
      job_q[load_ptr_q] <= load_job_i;
    end
  end

  // ==========================================================================
  // Channel LLRs
  // ==========================================================================

  bng_chanbuf_llr u_llr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_buf_i (load_ptr_q),
      .chan_we_i  (chan_we_i),
      .chan_addr_i(chan_addr_i),
      .chan_data_i(chan_data_i),
      .dec_buf_i  (dec_ptr_q),
      .dec_llr_o  (dec_llr_o)
  );

  // ==========================================================================
  // Frozen masks and node labels
  // ==========================================================================

  bng_chanbuf_setup u_setup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_done_i   (load_done_i),
      .load_buf_i    (load_ptr_q),
      .frozen_i      (frozen_i),
      .label_start_i (label_start_q),
      .label_buf_i   (label_buf_q),
      .label_n_log2_i(job_q[label_buf_q].code.n_log2),
      .label_done_o  (label_done),
      .dec_buf_i     (dec_ptr_q),
      .dec_frozen_o  (dec_frozen_o),
      .dec_labels_o  (dec_labels_o)
  );

  // ==========================================================================
  // Buffer states
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NUM_BUFS{CHANBUF_FREE}};
      load_ptr_q    <= 1'b0;
      dec_ptr_q     <= 1'b0;
      labels_done_q <= '0;
      label_buf_q   <= 1'b0;
      label_start_q <= 1'b0;
      release_q     <= 1'b0;
    end else begin
      label_start_q <= load_done_i;
      release_q     <= dec_release_i;

      if (load_start_i) begin
        state_q[load_ptr_q]       <= CHANBUF_LOAD;
        labels_done_q[load_ptr_q] <= 1'b0;
      end

      if (load_done_i) begin
        state_q[load_ptr_q] <= CHANBUF_SETUP;
        label_buf_q         <= load_ptr_q;
        load_ptr_q          <= !load_ptr_q;
      end

      if (label_done) begin
        labels_done_q[label_buf_q] <= 1'b1;
      end

      for (int b = 0; b < NUM_BUFS; b++) begin
        if (state_q[b] == CHANBUF_SETUP && labels_done_q[b]) begin
          state_q[b] <= CHANBUF_READY;
        end
      end

      if (dec_start_i) begin
        state_q[dec_ptr_q] <= CHANBUF_DECODE;
      end

      if (dec_release_i) begin
        state_q[dec_ptr_q] <= CHANBUF_FREE;
        dec_ptr_q          <= !dec_ptr_q;
      end
    end
  end

  assign chan_release_o = release_q;

  // ==========================================================================
  // Decode view
  // ==========================================================================

  assign dec_ready_o = (state_q[dec_ptr_q] == CHANBUF_READY);
  assign dec_busy    = (state_q[dec_ptr_q] == CHANBUF_DECODE);
  assign dec_job_o   = job_q[dec_ptr_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef BNG_ASSERT_ON
  localparam int unsigned WordShift = $clog2(CHAN_LLRS);

  logic [   LOG_N_W-1:0] load_n_log2;
  logic [CHAN_WORDS-1:0] written_q;
  logic [CHAN_WORDS-1:0] written_now;
  logic [CHAN_WORDS-1:0] words_below_n;

  assign load_n_log2   = load_start_i ? load_job_i.code.n_log2 : job_q[load_ptr_q].code.n_log2;
  assign written_now   = chan_we_i ? (CHAN_WORDS'(1'b1) << chan_addr_i) : '0;
  assign words_below_n = ~({CHAN_WORDS{1'b1}} << (CHAN_WORDS >> (LOG_N_MAX - int'(load_n_log2))));

  // Words written since load_start_i, which may share its cycle with the
  // first word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (load_start_i) begin
      written_q <= written_now;
    end else begin
      written_q <= written_q | written_now;
    end
  end
`endif

  `BNG_ASSERT_KNOWN(LoadStartKnown, load_start_i)
  `BNG_ASSERT_KNOWN(LoadDoneKnown, load_done_i)
  `BNG_ASSERT_KNOWN(WriteKnown, chan_we_i)
  `BNG_ASSERT_KNOWN(DecStartKnown, dec_start_i)
  `BNG_ASSERT_KNOWN(DecReleaseKnown, dec_release_i)
  `BNG_ASSERT(LoadNeedsFreeBuffer, load_start_i |-> state_q[load_ptr_q] == CHANBUF_FREE)
  `BNG_ASSERT(WriteOnlyIntoLoad,
              chan_we_i |-> (state_q[load_ptr_q] == CHANBUF_LOAD || load_start_i))
  `BNG_ASSERT(WriteBelowN, chan_we_i |-> (({chan_addr_i, WordShift'(0)} >> load_n_log2) == '0))
  `BNG_ASSERT(WriteOnce, (chan_we_i && !load_start_i) |-> ((written_q & written_now) == '0))
  `BNG_ASSERT(DoneOnlyAfterStart, load_done_i |-> state_q[load_ptr_q] == CHANBUF_LOAD)
  `BNG_ASSERT(DoneAllWritten, load_done_i |-> ((written_q | written_now) == words_below_n))
  `BNG_ASSERT(StartNotWithDone, !(load_start_i && load_done_i))
  `BNG_ASSERT(NoLoadIntoDecodeBuffer, chan_we_i |-> !(dec_busy && dec_ptr_q == load_ptr_q))
  `BNG_ASSERT(LabelerFree, load_done_i |-> !label_start_q)
  `BNG_ASSERT(StartOnlyWhenReady, dec_start_i |-> dec_ready_o)
  `BNG_ASSERT(ReleaseOnlyWhenDecoding, dec_release_i |-> dec_busy)
  `BNG_ASSERT(ReleaseAfterStart, dec_release_i |-> !dec_start_i)

endmodule

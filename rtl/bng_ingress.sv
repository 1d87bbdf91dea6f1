// ============================================================================
// bng_ingress.sv : stream slave and double CCE store
// ============================================================================

`include "bng_assert.svh"

module bng_ingress
  import bng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Soft-bit stream
    input  logic                              s_axis_tvalid_i,
    output logic                              s_axis_tready_o,
    input  logic [WORD_LLRS*STREAM_LLR_W-1:0] s_axis_tdata_i,
    input  logic [             WORD_LLRS-1:0] s_axis_tkeep_i,
    input  logic                              s_axis_tlast_i,
    input  logic [                       1:0] s_axis_tuser_i,

    // Scheduler
    input  logic [NUM_BUFS-1:0]                      owned_i,
    input  logic [NUM_BUFS-1:0]                      valid_clear_i,
    output logic [NUM_BUFS-1:0]                      valid_o,
    output logic [NUM_BUFS-1:0]                      filling_o,
    output logic [NUM_BUFS-1:0]                      fill_start_o,
    output logic [NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len_o,

    // Register file
    output logic [NUM_BUFS-1:0] fill_done_o,
    output logic                overflow_o,
    output logic                dropped_o,
    output logic                abandoned_o,

    // Store read port
    input  logic                           store_rd_i,
    input  logic                           store_rd_buffer_i,
    input  logic        [STORE_ADDR_W-1:0] store_rd_addr_i,
    output store_word_t                    store_rd_data_o
);

  // ==========================================================================
  // Beat decode
  // ==========================================================================

  localparam int unsigned TuserFirst = 0;
  localparam int unsigned TuserBuffer = 1;
  localparam int unsigned BeatCountW = $clog2(WORD_LLRS + 1);

  localparam logic [STORE_LLR_IDX_W-1:0] StoreFull = STORE_LLR_IDX_W'(STORE_LLRS);

  logic                                            out_of_reset_q;
  logic [       NUM_BUFS-1:0]                      valid_q;
  logic [       NUM_BUFS-1:0]                      fill_done_q;
  logic [       NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len_q;
  logic                                            fill_active_q;
  logic                                            fill_buffer_q;

  logic                                            beat_first;
  logic                                            beat_buffer;
  logic                                            first_blocked;
  logic                                            accept;
  logic                                            start;
  logic                                            continue_fill;
  logic                                            target_buffer;
  logic [STORE_LLR_IDX_W-1:0]                      target_len;
  logic [     BeatCountW-1:0]                      beat_llrs;
  logic                                            beat_overflow;
  logic                                            beat_write;

  assign beat_first = s_axis_tuser_i[TuserFirst];
  assign beat_buffer = s_axis_tuser_i[TuserBuffer];

  // A first beat waits while its buffer is owned or holds an unsearched fill.
  // TREADY uses the beat's own TUSER, owned_i and flops only.
  assign first_blocked = beat_first && (owned_i[beat_buffer] || valid_q[beat_buffer]);
  assign s_axis_tready_o = out_of_reset_q && !first_blocked;

  assign accept = s_axis_tvalid_i && s_axis_tready_o;
  assign start = accept && beat_first;
  assign continue_fill = accept && !beat_first && fill_active_q;

  assign target_buffer = beat_first ? beat_buffer : fill_buffer_q;
  assign target_len = start ? '0 : fill_len_q[target_buffer];
  assign beat_llrs = s_axis_tlast_i ? BeatCountW'($countones(
      s_axis_tkeep_i
  )) : BeatCountW'(WORD_LLRS);

  // The length only ever grows by whole beats before TLAST, so a beat either
  // fits entirely or finds the buffer full.
  assign beat_overflow = (start || continue_fill) && (target_len == StoreFull) && (beat_llrs != '0);
  assign beat_write = (start || continue_fill) && (target_len != StoreFull);

  // The scheduler's occasion start waits on fill_start_o, so each bit is its
  // own short cone from the beat and flops, apart from the loaded accept net
  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_fill_start
    assign fill_start_o[b] = s_axis_tvalid_i && beat_first && (beat_buffer == 1'(b))
                          && out_of_reset_q && !owned_i[b] && !valid_q[b];
  end

  // ==========================================================================
  // Fill state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_buffer_q <= 1'b0;
    end else if (start) begin
      fill_active_q <= !s_axis_tlast_i;
      fill_buffer_q <= beat_buffer;
    end else if (continue_fill && s_axis_tlast_i) begin
      fill_active_q <= 1'b0;
    end
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_buffer_state
    logic filling;
    logic targeted;
    logic abandon;

    assign filling  = fill_active_q && (fill_buffer_q == 1'(b));
    assign targeted = (start || continue_fill) && (target_buffer == 1'(b));
    assign abandon  = start && filling && (beat_buffer != 1'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[b]     <= 1'b0;
        fill_done_q[b] <= 1'b0;
        fill_len_q[b]  <= '0;
      end else begin
        // Discard is ignored while the buffer fills, and a TLAST wins
        if (valid_clear_i[b] && !filling) begin
          valid_q[b] <= 1'b0;
        end

        if (targeted) begin
          valid_q[b]     <= s_axis_tlast_i;
          fill_done_q[b] <= s_axis_tlast_i;
          if (beat_write) begin
            fill_len_q[b] <= target_len + STORE_LLR_IDX_W'(beat_llrs);
          end else begin
            fill_len_q[b] <= target_len;
          end
        end else if (abandon) begin
          fill_len_q[b] <= '0;
        end
      end
    end

    assign filling_o[b] = filling;
  end

  assign valid_o     = valid_q;
  assign fill_done_o = fill_done_q;
  assign fill_len_o  = fill_len_q;

  // ==========================================================================
  // Event pulses
  // ==========================================================================

  logic overflow_q;
  logic dropped_q;
  logic abandoned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q  <= 1'b0;
      dropped_q   <= 1'b0;
      abandoned_q <= 1'b0;
    end else begin
      overflow_q  <= beat_overflow;
      dropped_q   <= accept && !beat_first && !fill_active_q;
      abandoned_q <= start && fill_active_q;
    end
  end

  assign overflow_o  = overflow_q;
  assign dropped_o   = dropped_q;
  assign abandoned_o = abandoned_q;

  // ==========================================================================
  // Store write stage
  // ==========================================================================

  logic                           wr_valid_q;
  logic                           wr_buffer_q;
  logic        [STORE_ADDR_W-1:0] wr_addr_q;
  store_word_t                    wr_data_q;
  store_word_t                    beat_word;

  localparam logic signed [STREAM_LLR_W-1:0] StreamHigh = STREAM_LLR_W'(STORE_LLR_MAX);
  localparam logic signed [STREAM_LLR_W-1:0] StreamLow = -StreamHigh;
  localparam logic signed [STORE_LLR_W-1:0] StoreHigh = STORE_LLR_W'(STORE_LLR_MAX);
  localparam logic signed [STORE_LLR_W-1:0] StoreLow = -StoreHigh;

  for (genvar j = 0; j < WORD_LLRS; j++) begin : gen_saturate
    logic signed [STREAM_LLR_W-1:0] stream_llr;

    assign stream_llr = s_axis_tdata_i[j*STREAM_LLR_W+:STREAM_LLR_W];

    always_comb begin
      if (stream_llr > StreamHigh) begin
        beat_word[j] = StoreHigh;
      end else if (stream_llr < StreamLow) begin
        beat_word[j] = StoreLow;
      end else begin
        beat_word[j] = stream_llr[STORE_LLR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q  <= 1'b0;
      wr_buffer_q <= 1'b0;
      wr_addr_q   <= '0;
    end else begin
      wr_valid_q <= beat_write;
      if (beat_write) begin
        wr_buffer_q <= target_buffer;
        wr_addr_q   <= target_len[STORE_ADDR_W+2:3];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_write) begin
      wr_data_q <= beat_word;
    end
  end

  // ==========================================================================
  // Store RAMs
  // ==========================================================================

  logic        rd_buffer_q;
  store_word_t ram_rdata   [NUM_BUFS];

  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_store
    logic write_hit;
    logic read_hit;

    assign write_hit = wr_valid_q && (wr_buffer_q == 1'(b));
    assign read_hit  = store_rd_i && (store_rd_buffer_i == 1'(b));

    bng_ram_sp #(
        .Depth(STORE_WORDS),
        .Width(STORE_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write_hit || read_hit),
        .we_i   (write_hit),
        .addr_i (write_hit ? wr_addr_q : store_rd_addr_i),
        .wdata_i(wr_data_q),
        .rdata_o(ram_rdata[b])
    );

    `BNG_ASSERT(StorePortOneUser, !(write_hit && read_hit))
    `BNG_ASSERT(StoreWriteNotOwned, write_hit |-> !owned_i[b])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_buffer_q <= 1'b0;
    end else if (store_rd_i) begin
      rd_buffer_q <= store_rd_buffer_i;
    end
  end

  assign store_rd_data_o = ram_rdata[rd_buffer_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT_IN_RESET(NoReadyInReset, !s_axis_tready_o)
  `BNG_ASSERT_KNOWN(TreadyKnown, s_axis_tready_o)
  `BNG_ASSERT_KNOWN(TvalidKnown, s_axis_tvalid_i)
  `BNG_ASSERT(BeatKnown, s_axis_tvalid_i |-> !$isunknown({s_axis_tuser_i, s_axis_tlast_i,
                                                          s_axis_tkeep_i}))
  `BNG_ASSERT_STABLE(StreamStable, s_axis_tvalid_i, s_axis_tready_o, {
                     s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i})
  `BNG_ASSERT(FillNotIntoOwned, (start || continue_fill) |-> !owned_i[target_buffer])
  `BNG_ASSERT(ReadNotFilling, store_rd_i |-> !filling_o[store_rd_buffer_i])
  `BNG_ASSERT(ReadKnown, store_rd_i |-> !$isunknown({store_rd_buffer_i, store_rd_addr_i}))
  `BNG_ASSERT(FillStartIsStart, fill_start_o == (start ? (NUM_BUFS'(1) << beat_buffer) : '0))
  `BNG_ASSERT_ONEHOT0(OneFill, filling_o)
  `BNG_ASSERT(ValidNotFilling, (valid_q & filling_o) == '0)
  `BNG_ASSERT(FillLenInRange, (fill_len_q[0] <= StoreFull) && (fill_len_q[1] <= StoreFull))
  `BNG_ASSERT(FillLenWholeBeats, fill_active_q |-> (fill_len_q[fill_buffer_q][2:0] == '0))

  `BNG_COVER(CoverAbandon, abandoned_q)
  `BNG_COVER(CoverOverflow, overflow_q)
  `BNG_COVER(CoverFirstStalled, s_axis_tvalid_i && beat_first && !s_axis_tready_o && out_of_reset_q)

endmodule

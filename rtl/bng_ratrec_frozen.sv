// ============================================================================
// bng_ratrec_frozen.sv : frozen-set builder, 32 sequence entries a cycle
// ============================================================================

`include "bng_assert.svh"

module bng_ratrec_frozen
  import bng_pkg::*;
  import bng_tables_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic     [LOG_N_W-1:0] n_log2_i,
    input  logic     [    K_W-1:0] k_i,
    input  rm_mode_e               mode_i,
    input  logic     [  POS_W-1:0] punct_len_i,
    input  logic     [  POS_W-1:0] prefix_len_i,
    input  logic     [    E_W-1:0] e_i,
    output logic                   busy_o,
    output logic     [  N_MAX-1:0] frozen_o
);

  // ==========================================================================
  // Scan tables
  // ==========================================================================

  localparam int unsigned Lanes = 32;
  localparam int unsigned Sizes = LOG_N_MAX - 6 + 1;  // N = 64 to 512
  localparam int unsigned SizeW = $clog2(Sizes);
  localparam int unsigned Batches = N_MAX / Lanes;
  localparam int unsigned BatchW = $clog2(Batches);

  typedef logic [Sizes-1:0][N_MAX-1:0][POS_W-1:0] size_table_t;

  // Positions below N in decreasing reliability, per code size, and their
  // circular-buffer indices Pinv(p / B) B + p mod B
  function automatic size_table_t scan_table(input bit buffer_order);
    size_table_t table_out;
    int unsigned taken;
    int unsigned shift;
    int unsigned position;
    for (int s = 0; s < Sizes; s++) begin
      table_out[s] = '0;
      shift = s + 6 - SUBBLOCK_BITS;
      taken = 0;
      for (int r = RELIABILITY_SIZE - 1; r >= 0; r--) begin
        position = int'(RELIABILITY_512[r]);
        if (position < (64 << s)) begin
          if (buffer_order) begin
            table_out[s][taken] = POS_W'((int'(SUBBLOCK_INVERSE[position>>shift]) << shift) |
                                              (position & ((1 << shift) - 1)));
          end else begin
            table_out[s][taken] = POS_W'(position);
          end
          taken++;
        end
      end
    end
    return table_out;
  endfunction

  localparam size_table_t ScanPositions = scan_table(1'b0);
  localparam size_table_t ScanIndices = scan_table(1'b1);

  // ==========================================================================
  // Batch counter
  // ==========================================================================

  logic              run_q;
  logic [BatchW-1:0] batch_q;
  logic [BatchW-1:0] last_batch;
  logic [ SizeW-1:0] size_index;

  assign size_index = SizeW'(n_log2_i - LOG_N_W'(6));
  assign last_batch = {BatchW{1'b1}} >> (LOG_N_W'(LOG_N_MAX) - n_log2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      batch_q <= '0;
    end else if (start_i) begin
      run_q   <= 1'b1;
      batch_q <= '0;
    end else if (run_q) begin
      run_q   <= (batch_q != last_batch);
      batch_q <= batch_q + BatchW'(1);
    end
  end

  // ==========================================================================
  // Eligibility
  // ==========================================================================

  logic [ Lanes-1:0] eligible;
  logic [ Lanes-1:0] eligible_q;
  logic              eligible_valid_q;
  logic [BatchW-1:0] eligible_batch_q;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    logic [Sizes-1:0][Batches-1:0][POS_W-1:0] lane_positions;
    logic [Sizes-1:0][Batches-1:0][POS_W-1:0] lane_indices;
    logic [POS_W-1:0]                         position;
    logic [POS_W-1:0]                         index;

    // Column of the scan tables seen by the lane
    for (genvar s = 0; s < Sizes; s++) begin : gen_size
      for (genvar b = 0; b < Batches; b++) begin : gen_batch
        assign lane_positions[s][b] = ScanPositions[s][b*Lanes+l];
        assign lane_indices[s][b]   = ScanIndices[s][b*Lanes+l];
      end
    end

    assign position = lane_positions[size_index][batch_q];
    assign index    = lane_indices[size_index][batch_q];

    always_comb begin
      case (mode_i)
        MODE_PUNCTURE: eligible[l] = (index >= punct_len_i) && (position >= prefix_len_i);
        MODE_SHORTEN:  eligible[l] = (E_W'(index) < e_i);
        default:       eligible[l] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_valid_q <= 1'b0;
      eligible_q       <= '0;
      eligible_batch_q <= '0;
    end else begin
      eligible_valid_q <= run_q && !start_i;
      eligible_q       <= eligible;
      eligible_batch_q <= batch_q;
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned Levels = $clog2(Lanes);

  // Inclusive prefix counts as a log-depth tree
  logic [Levels:0][Lanes-1:0][CountW-1:0] prefix;

  for (genvar l = 0; l < Lanes; l++) begin : gen_prefix_leaf
    assign prefix[0][l] = CountW'(eligible_q[l]);
  end

  for (genvar level = 0; level < Levels; level++) begin : gen_prefix_level
    for (genvar l = 0; l < Lanes; l++) begin : gen_prefix_lane
      if (l >= (1 << level)) begin : gen_add
        assign prefix[level+1][l] = prefix[level][l] + prefix[level][l-(1<<level)];
      end else begin : gen_pass
        assign prefix[level+1][l] = prefix[level][l];
      end
    end
  end

  logic [   K_W-1:0] open_q;
  logic [ Lanes-1:0] selected;
  logic [ Lanes-1:0] selected_q;
  logic              selected_valid_q;
  logic [BatchW-1:0] selected_batch_q;
  logic [CountW-1:0] batch_count;

  assign batch_count = prefix[Levels][Lanes-1];

  for (genvar l = 0; l < Lanes; l++) begin : gen_select
    assign selected[l] = eligible_q[l] && (K_W'(prefix[Levels][l]) <= open_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= '0;
      selected_valid_q <= 1'b0;
      selected_q       <= '0;
      selected_batch_q <= '0;
    end else begin
      if (start_i) begin
        open_q <= k_i;
      end else if (eligible_valid_q) begin
        open_q <= (K_W'(batch_count) >= open_q) ? '0 : open_q - K_W'(batch_count);
      end
      selected_valid_q <= eligible_valid_q && !start_i;
      selected_q       <= selected;
      selected_batch_q <= eligible_batch_q;
    end
  end

  // ==========================================================================
  // Frozen mask
  // ==========================================================================

  logic [N_MAX-1:0] frozen_q;
  logic [N_MAX-1:0] chosen;

  // Every table index is a loop constant, so each mask bit only compares the
  // batch and looks at one lane
  always_comb begin
    chosen = '0;
    for (int s = 0; s < Sizes; s++) begin
      for (int t = 0; t < (64 << s); t++) begin
        if (size_index == SizeW'(s) && selected_batch_q == BatchW'(t / Lanes) &&
            selected_q[t%Lanes]) begin
          chosen[ScanPositions[s][t]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= '1;
    end else if (start_i) begin
      frozen_q <= '1;
    end else if (selected_valid_q) begin
      frozen_q <= frozen_q & ~chosen;
    end
  end

  assign frozen_o = frozen_q;
  assign busy_o   = run_q || eligible_valid_q || selected_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `BNG_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `BNG_ASSERT(
      SizeInRange,
      (start_i || busy_o) |-> (n_log2_i >= LOG_N_W'(6)) && (n_log2_i <= LOG_N_W'(LOG_N_MAX)))
  `BNG_ASSERT(InputsStable, busy_o |-> $stable({n_log2_i, k_i, mode_i, punct_len_i, prefix_len_i,
                                                e_i}))
  `BNG_ASSERT(InformationFilled, $fell(busy_o) |-> (open_q == '0))

endmodule

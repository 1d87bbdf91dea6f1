// ============================================================================
// bng_dpi_pkg.sv : imports of the C reference model
// ============================================================================

package bng_dpi_pkg;

  // --------------------------------------------------------------------------
  // Job flags and modes
  // --------------------------------------------------------------------------

  // The constants are used by the importing testbenches, not here.
  // verilator lint_off UNUSEDPARAM
  localparam int JobNoiseless = 32'h1;
  localparam int JobNoiseOnly = 32'h2;
  localparam int JobSaturated = 32'h4;

  localparam int ModeRepetition = 0;
  localparam int ModePuncturing = 1;
  localparam int ModeShortening = 2;
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Job
  // --------------------------------------------------------------------------

  import "DPI-C" function chandle bng_dpi_job_new(
    input int  a,
    input int  e,
    input int  rnti,
    input int  seed,
    input real snr_db,
    input int  flags
  );
  import "DPI-C" function void bng_dpi_job_free(input chandle job);

  import "DPI-C" function int bng_dpi_job_n_log2(input chandle job);
  import "DPI-C" function int bng_dpi_job_k(input chandle job);
  import "DPI-C" function int bng_dpi_job_mode(input chandle job);
  import "DPI-C" function int bng_dpi_job_a(input chandle job);
  import "DPI-C" function int bng_dpi_job_e(input chandle job);

  import "DPI-C" function int bng_dpi_job_stream_llr(
    input chandle job,
    input int i
  );
  import "DPI-C" function int bng_dpi_job_store_llr(
    input chandle job,
    input int i
  );
  import "DPI-C" function int bng_dpi_job_chan_llr(
    input chandle job,
    input int i
  );
  import "DPI-C" function int bng_dpi_job_frozen(
    input chandle job,
    input int i
  );
  import "DPI-C" function int bng_dpi_job_payload_bit(
    input chandle job,
    input int i
  );

  import "DPI-C" function chandle bng_dpi_job_empty(
    input int a,
    input int e
  );
  import "DPI-C" function void bng_dpi_job_set_store_llr(
    input chandle job,
    input int i,
    input int v
  );
  import "DPI-C" function void bng_dpi_job_recover(input chandle job);

  // --------------------------------------------------------------------------
  // Fixed-point decode
  // --------------------------------------------------------------------------

  import "DPI-C" function chandle bng_dpi_decode(
    input chandle job,
    input int rnti_valid_mask,
    input int rnti0,
    input int rnti1,
    input int rnti2,
    input int rnti3,
    input int build_scan
  );
  import "DPI-C" function void bng_dpi_dec_free(input chandle dec);

  import "DPI-C" function int bng_dpi_dec_detected(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_early(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_rnti_slot(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_rnti(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_margin(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_payload_bit(
    input chandle dec,
    input int i
  );
  import "DPI-C" function int bng_dpi_dec_chosen_slot(input chandle dec);

  // Selection trace, continued past an early end up to walk_rounds
  import "DPI-C" function int bng_dpi_dec_rounds(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_walk_rounds(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_round_metric(
    input chandle dec,
    input int r,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_round_parent(
    input chandle dec,
    input int r,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_round_choice(
    input chandle dec,
    input int r,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_round_active(
    input chandle dec,
    input int r
  );

  // Final list state
  import "DPI-C" function int bng_dpi_dec_final_active(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_decided(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_final_metric(
    input chandle dec,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_final_flag(
    input chandle dec,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_final_mask(
    input chandle dec,
    input int slot
  );
  import "DPI-C" function int bng_dpi_dec_final_ubit(
    input chandle dec,
    input int slot,
    input int j
  );

  // Cost counts
  import "DPI-C" function int bng_dpi_dec_node_steps(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_step_cycles(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_leaves(input chandle dec);
  import "DPI-C" function int bng_dpi_dec_leaves_kind(
    input chandle dec,
    input int kind
  );
  import "DPI-C" function int bng_dpi_dec_leaf_size_max(
    input chandle dec,
    input int kind
  );
  import "DPI-C" function int bng_dpi_dec_crc_bits_ux(input chandle dec);

  // --------------------------------------------------------------------------
  // Frame counts
  // --------------------------------------------------------------------------

  // Payload width of bng_dpi_counts_add, BNG_A_MAX of the model
  localparam int DpiPayloadMax = 140;

  import "DPI-C" function chandle bng_dpi_counts_new();
  import "DPI-C" function void bng_dpi_counts_free(input chandle counts);
  import "DPI-C" function void bng_dpi_counts_add(
    input chandle                     counts,
    input int                         a,
    input int                         noise_only,
    input int                         rnti_tx,
    input bit     [DpiPayloadMax-1:0] sent,
    input int                         detected,
    input int                         early,
    input int                         rnti,
    input bit     [DpiPayloadMax-1:0] seen
  );

  import "DPI-C" function int bng_dpi_counts_frames(input chandle counts);
  import "DPI-C" function int bng_dpi_counts_block_errors(input chandle counts);
  import "DPI-C" function int bng_dpi_counts_false_detections(input chandle counts);
  import "DPI-C" function int bng_dpi_counts_detections(input chandle counts);
  import "DPI-C" function int bng_dpi_counts_early_ends(input chandle counts);

endpackage

// ============================================================================
// bng_occ_pkg.sv : imports of the occasion-level model
// ============================================================================

package bng_occ_pkg;

  // verilator lint_off UNUSEDPARAM
  localparam int OccOutside   = 32'h1;
  localparam int OccShortCode = 32'h2;
  localparam int OccShortFill = 32'h4;

  // Job flag of bng_dpi_job_new that inverts the CRC bit decided last
  localparam int JobLateCrc   = 32'h8;
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Set-up
  // ==========================================================================

  import "DPI-C" function chandle bng_occ_new(input int build_scan);
  import "DPI-C" function void bng_occ_free(input chandle occ);

  import "DPI-C" function void bng_occ_set_reg(
    input chandle occ,
    input int offset,
    input int value
  );
  import "DPI-C" function void bng_occ_set_llr(
    input chandle occ,
    input int i,
    input int stream_llr
  );
  import "DPI-C" function void bng_occ_set_fill_len(
    input chandle occ,
    input int llrs
  );
  import "DPI-C" function void bng_occ_set_number(
    input chandle occ,
    input int occasion
  );
  import "DPI-C" function void bng_occ_set_flags(
    input chandle occ,
    input int flags
  );
  import "DPI-C" function int bng_occ_run(input chandle occ);

  // ==========================================================================
  // Jobs and records
  // ==========================================================================

  import "DPI-C" function int bng_occ_jobs(input chandle occ);
  import "DPI-C" function int bng_occ_job_cand(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_size(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_merged(
    input chandle occ,
    input int j,
    input int half
  );
  import "DPI-C" function int bng_occ_job_invalid(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_detected(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_early(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_rounds(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_pairs(input chandle occ);
  import "DPI-C" function int bng_occ_job_first_pair(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_last_pair(
    input chandle occ,
    input int j
  );
  import "DPI-C" function int bng_occ_job_word(
    input chandle occ,
    input int j,
    input int w
  );
  import "DPI-C" function int bng_occ_used(
    input chandle occ,
    input int half
  );
  import "DPI-C" function int bng_occ_end_word(
    input chandle occ,
    input int w
  );

endpackage

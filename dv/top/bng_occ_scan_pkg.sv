// ============================================================================
// bng_occ_scan_pkg.sv : imports of the scan occasion model
// ============================================================================

package bng_occ_scan_pkg;

  // verilator lint_off UNUSEDPARAM
  localparam int OccScanShortCode = 32'h2;
  localparam int OccScanShortFill = 32'h4;
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Set-up
  // ==========================================================================

  import "DPI-C" function chandle bng_occ_scan_new();
  import "DPI-C" function void bng_occ_scan_free(input chandle occ);
  import "DPI-C" function void bng_occ_scan_set_reg(
    input chandle occ,
    input int     offset,
    input int     value
  );
  import "DPI-C" function void bng_occ_scan_set_llr(
    input chandle occ,
    input int     i,
    input int     stream_llr
  );
  import "DPI-C" function void bng_occ_scan_set_fill_len(
    input chandle occ,
    input int     llrs
  );
  import "DPI-C" function void bng_occ_scan_set_number(
    input chandle occ,
    input int     occasion
  );
  import "DPI-C" function void bng_occ_scan_set_flags(
    input chandle occ,
    input int     flags
  );
  import "DPI-C" function int bng_occ_scan_run(input chandle occ);

  // ==========================================================================
  // Positions
  // ==========================================================================

  import "DPI-C" function int bng_occ_scan_positions(input chandle occ);
  import "DPI-C" function int bng_occ_scan_position(
    input chandle occ,
    input int     i
  );
  import "DPI-C" function int bng_occ_scan_order(input int position);

  // ==========================================================================
  // Jobs and end record
  // ==========================================================================

  import "DPI-C" function int bng_occ_scan_jobs(input chandle occ);
  import "DPI-C" function int bng_occ_scan_job_decode(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_invalid(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_early(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_unflagged(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_margin(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_rnti(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_detected(
    input chandle occ,
    input int     j
  );
  import "DPI-C" function int bng_occ_scan_job_word(
    input chandle occ,
    input int     j,
    input int     w
  );
  import "DPI-C" function int bng_occ_scan_end_word(
    input chandle occ,
    input int     w
  );

endpackage

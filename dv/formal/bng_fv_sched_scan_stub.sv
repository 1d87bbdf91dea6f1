// ============================================================================
// bng_fv_sched_scan_stub.sv : free scan enumerator for the ownership proof
// ============================================================================

`include "bng_fv.svh"

// Stands in for the scan enumerator in the scan ownership proof. Its outputs
// are free, held only to the offer contract, so that SCAN_LIMIT can end an
// occasion within a few cycles instead of after the 96th decode.
module bng_sched_scan
  import bng_pkg::*;
#(
    parameter int unsigned JobCountW = 11
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                              start_i,
    input occ_config_t                       start_cfg_i,
    input scan_pos_t                         start_first_i,
    input logic                              start_empty_i,
    input logic        [      JobCountW-1:0] start_left_i,
    input logic        [STORE_LLR_IDX_W-1:0] start_fill_len_i,
    input logic        [          OCC_W-1:0] run_occasion_i,
    input logic                              run_buffer_i,
    input logic                              issue_i,
    input logic                              flush_i,

    input logic [NUM_CORES-1:0] chan_release_i,

    output logic job_valid_o,
    output job_t job_o,
    input  logic job_ready_i,
    output logic offer_o,

    output logic                      remaining_o,
    output logic      [JobCountW-1:0] skipped_o,
    output logic      [JobCountW-1:0] invalid_o,
    output scan_pos_t                 next_o,
    output logic                      limit_o,
    output logic                      short_fill_o
);

  // Read_slang gives each read of an undriven net its own free value, so the
  // outputs come from one register that loads a free value every cycle.
  localparam int unsigned FreeW = 1 + $bits(job_t) + 1 + 1 + 2 * JobCountW + $bits(scan_pos_t) + 2;

  logic [FreeW-1:0] free_next;
  logic [FreeW-1:0] free_q;

  always_ff @(posedge clk_i) begin
    free_q <= free_next;
  end

  assign {job_valid_o, job_o, offer_o, remaining_o, skipped_o, invalid_o, next_o, limit_o,
          short_fill_o} = free_q;

  bng_fv_sched_enum #(
      .Assume  (1'b1),
      .CheckEnv(1'b0)
  ) u_contract (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .issue_i       (issue_i),
      .flush_i       (flush_i),
      .run_occasion_i(run_occasion_i),
      .run_buffer_i  (run_buffer_i),
      .job_valid_o   (job_valid_o),
      .job_o         (job_o),
      .job_ready_i   (job_ready_i),
      .offer_o       (offer_o),
      .remaining_o   (remaining_o),
      .pipe_busy     (1'b0)
  );

endmodule

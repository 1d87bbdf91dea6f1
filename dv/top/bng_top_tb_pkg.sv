// ============================================================================
// bng_top_tb_pkg.sv : classes of the top-level testbench
// ============================================================================

package bng_top_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::A_MAX;
  import bng_pkg::A_MIN;
  import bng_pkg::CCE_LLRS_RESET;
  import bng_pkg::END_QUEUE_DEPTH;
  import bng_pkg::NUM_CAND;
  import bng_pkg::NUM_RNTI;
  import bng_pkg::NUM_SIZES;
  import bng_pkg::STORE_LLRS;
  import bng_dpi_pkg::*;
  import bng_occ_pkg::*;
  import bng_occ_scan_pkg::*;
  import bng_tb_pkg::*;

  // Register map, generated from the register header at build time
  `include "bng_regs.svh"

  // Inputs change on the falling edge and outputs are read this long after
  // it, well before the next rising edge.
  localparam int SettlePs = 600;

  typedef bit [15:0][31:0] record_t;

  // Probes driven by the testbench module. The cores' results are sampled
  // at bng_top, and a counter preset is forced into the register block.
  localparam int NumCounters = 6;

  int unsigned     both_detect_count;
  longint unsigned both_detect_cycle;
  longint unsigned result_rise[2];
  bit [NumCounters-1:0] preset_request;
  bit [31:0]       preset_value;

  `include "bng_log.svh"
  `include "bng_stream_source.svh"
  `include "bng_apb_host.svh"
  `include "bng_axi_memory.svh"
  `include "bng_occasion.svh"
  `include "bng_firmware.svh"
  `include "bng_top_env.svh"
  `include "bng_top_tests.svh"
  `include "bng_scan_occasion.svh"
  `include "bng_scan_firmware.svh"
  `include "bng_top_scan_tests.svh"
  `include "bng_top_reg_tests.svh"

endpackage

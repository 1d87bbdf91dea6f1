// ============================================================================
// bng_crc_pkg.sv : distributed CRC types and interleaver table
// ============================================================================

package bng_crc_pkg;

  import bng_pkg::*;
  import bng_tables_pkg::IIL_SIZE;
  import bng_tables_pkg::IIL_PATTERN_MAX;
  import bng_crc_tables_pkg::CRC_BITS;
  import bng_crc_tables_pkg::CRC_XM;

  // verilog_format: off

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned CRC_LANES    = 4;                       // table entries a visit
  localparam int unsigned LANE_CNT_W   = 3;                       // 0 to 4 entries
  localparam int unsigned CRC_CHUNKS   = IIL_SIZE / CRC_LANES;    // 41
  localparam int unsigned CHUNK_W      = 6;
  localparam int unsigned SBIT_W       = 5;
  localparam int unsigned CRC_LOW      = 8;                       // CRC bits checked in both builds
  localparam int unsigned RESIDUE_BITS = CRC_BITS - CRC_LOW;      // 16

  // Waiting leaves. A leaf that finds the walk busy carries at most six
  // information bits, and at most six such leaves wait at once.
  localparam int unsigned QUEUE_DEPTH  = 6;
  localparam int unsigned QUEUE_BITS   = 6;
  localparam int unsigned QUEUE_CNT_W  = 3;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [CRC_BITS-1:0] syndrome_t;
  typedef logic [NUM_RNTI-1:0] rnti_mask_t;
  typedef logic [L-1:0][SLOT_W-1:0] slot_map_t;

  // One interleaver table entry, as a visit uses it
  typedef struct packed {
    logic              payload;  // payload bit, adds its column
    logic              crc_low;  // CRC bit 0 to 7
    logic [SBIT_W-1:0] sbit;     // CRC bit k: syndrome bit 23 - k
    syndrome_t         column;   // payload bit i: x^(A + 23 - i) mod g(x)
  } crc_lane_t;

  typedef struct packed {
    logic [INFO_W-1:0] position;  // pattern value, PI(j) + 164 - K
    crc_lane_t         lane;
  } table_entry_t;

  // Chosen path at the final choice, for the scan build's residue
  typedef struct packed {
    logic [RESIDUE_BITS-1:0] crc;       // bit t is CRC bit 8 + t
    logic [RESIDUE_BITS-1:0] syndrome;  // syndrome bits 15 to 0
  } crc_residue_t;

  // Waiting leaf of the CRC queue, with the broadcasts since the leaf before it
  typedef struct packed {
    logic [QUEUE_CNT_W-1:0]       count;
    logic [L-1:0][QUEUE_BITS-1:0] u;
    slot_map_t                    parent;
    logic [L-1:0]                 active;
  } crc_queue_entry_t;

  // verilog_format: on

  // ==========================================================================
  // Interleaver table
  // ==========================================================================

  // Entry t of the pattern holds P = PI(j) + 164 - K for every K that keeps
  // it, so payload bit i = P - 164 + K adds x^(163 - P) and CRC bit k sits
  // at P = 140 + k. Neither depends on K, and only the test P >= 164 - K does.
  localparam int unsigned TABLE_SLOTS = 1 << CHUNK_W;

  typedef table_entry_t [TABLE_SLOTS-1:0][CRC_LANES-1:0] crc_table_t;

  function automatic crc_table_t crc_table();
    crc_table_t entries;
    for (int c = 0; c < TABLE_SLOTS; c++) begin
      for (int w = 0; w < CRC_LANES; w++) begin
        entries[c][w] = '0;
      end
    end
    for (int t = 0; t < IIL_SIZE; t++) begin
      int position = int'(IIL_PATTERN_MAX[t]);
      table_entry_t entry = '0;
      entry.position = INFO_W'(position);
      if (position < A_MAX) begin
        entry.lane.payload = 1'b1;
        entry.lane.column  = CRC_XM[K_MAX-1-position];
      end else begin
        entry.lane.crc_low = (position < A_MAX + CRC_LOW);
        entry.lane.sbit    = SBIT_W'(K_MAX - 1 - position);
      end
      entries[t/CRC_LANES][t%CRC_LANES] = entry;
    end
    return entries;
  endfunction

  localparam crc_table_t CRC_TABLE = crc_table();

  // Table entry t of each pattern value
  typedef logic [K_MAX-1:0][INFO_W-1:0] table_index_t;

  function automatic table_index_t crc_table_index();
    table_index_t index = '0;
    for (int t = 0; t < IIL_SIZE; t++) begin
      index[IIL_PATTERN_MAX[t]] = INFO_W'(t);
    end
    return index;
  endfunction

  localparam table_index_t CRC_TABLE_INDEX = crc_table_index();

endpackage

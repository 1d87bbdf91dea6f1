// ============================================================================
// bng_pkg.sv : parameters, types and unit interfaces
// ============================================================================

package bng_pkg;

  // Constant groups are aligned by hand
  // verilog_format: off

  // ==========================================================================
  // Build
  // ==========================================================================

  typedef enum logic {
    BUILD_UE   = 1'b0,
    BUILD_SCAN = 1'b1
  } build_e;

  localparam logic [31:0] BNG_ID      = 32'h424E_4753;  // "BNGS"
  localparam logic [15:0] BNG_VERSION = 16'h0100;

  // ==========================================================================
  // Code and list sizes
  // ==========================================================================

  localparam int unsigned L          = 8;
  localparam int unsigned LOG_L      = 3;
  localparam int unsigned N_MAX      = 512;
  localparam int unsigned LOG_N_MAX  = 9;
  localparam int unsigned LOG_N_MIN  = 5;
  localparam int unsigned A_MIN      = 12;
  localparam int unsigned A_MAX      = 140;
  localparam int unsigned CRC_LEN    = 24;
  localparam int unsigned K_MAX      = A_MAX + CRC_LEN;  // 164
  localparam int unsigned E_MAX      = 2048;
  localparam int unsigned LEAF_MAX   = 32;  // RATE1 and SPC leaf size limit
  localparam int unsigned LANE_ELEMS = 64;  // f/g elements per path lane
  localparam int unsigned TREE_NODES = 2 * N_MAX - 1;  // 1,023

  localparam int unsigned LOG_N_W = 4;
  localparam int unsigned A_W     = 8;
  localparam int unsigned K_W     = 8;
  localparam int unsigned E_W     = 12;
  localparam int unsigned POS_W   = 9;  // bit position below N_MAX
  localparam int unsigned SLOT_W  = LOG_L;
  localparam int unsigned INFO_W  = 8;  // information bit index below K_MAX

  // ==========================================================================
  // Number formats
  // ==========================================================================

  localparam int unsigned STREAM_LLR_W = 8;
  localparam int unsigned STORE_LLR_W  = 6;
  localparam int unsigned LLR_W        = 8;
  localparam int unsigned LLR_MAG_W    = LLR_W - 1;  // |llr|, at most LLR_MAX
  localparam int signed   STORE_LLR_MAX = 31;
  localparam int signed   LLR_MAX      = 127;
  localparam int unsigned METRIC_W     = 16;
  localparam int unsigned METRIC_BOUND = N_MAX * 127;  // 65,024
  localparam int unsigned MARGIN_W     = 16;

  typedef logic signed [STORE_LLR_W-1:0] store_llr_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;

  // ==========================================================================
  // Occasion, candidates and RNTIs
  // ==========================================================================

  localparam int unsigned NUM_CAND    = 48;
  localparam int unsigned CAND_W      = 7;  // ue candidate or scan job index
  localparam int unsigned NUM_SIZES   = 4;
  localparam int unsigned SIZE_IDX_W  = 2;
  localparam int unsigned NUM_RNTI    = 4;
  localparam int unsigned RNTI_W      = 16;
  localparam int unsigned SCAN_JOBS   = 96;
  localparam int unsigned NUM_AL      = 5;  // AL 1, 2, 4, 8, 16
  localparam int unsigned AL_LOG2_W   = 3;
  localparam int unsigned CCE_W       = 8;
  localparam int unsigned CCE_MAX     = 135;
  localparam int unsigned OCC_W       = 16;
  localparam int unsigned NUM_CORES   = 2;
  localparam int unsigned CORE_W      = 1;

  localparam int unsigned CCE_LLRS_W     = 8;
  localparam int unsigned CCE_LLRS_MIN   = 16;
  localparam int unsigned CCE_LLRS_MAX   = 128;
  localparam int unsigned CCE_LLRS_RESET = 108;

  typedef struct packed {
    logic [NUM_RNTI-1:0]             valid;
    logic [NUM_RNTI-1:0][RNTI_W-1:0] value;
  } rnti_table_t;

  // Candidate descriptor as held in the live, pending and running sets
  typedef struct packed {
    logic [NUM_SIZES-1:0] size_mask;
    logic [AL_LOG2_W-1:0] al_log2;
    logic [CCE_W-1:0]     first_cce;
  } cand_desc_t;

  // Scan enumeration position
  typedef struct packed {
    logic [AL_LOG2_W-1:0]  al_log2;
    logic [CCE_W-1:0]      cce;
    logic [SIZE_IDX_W-1:0] size_idx;
  } scan_pos_t;

  // Shadowed occasion configuration, copied at GO
  typedef struct packed {
    logic [CCE_LLRS_W-1:0]         cce_llrs;
    logic [CCE_W-1:0]              n_cce;
    logic [NUM_SIZES-1:0][A_W-1:0] sizes;
    rnti_table_t                   rntis;
    logic [NUM_AL-1:0]             scan_al_mask;
    logic [NUM_SIZES-1:0]          scan_size_mask;
    logic [MARGIN_W-2:0]           scan_threshold;
    scan_pos_t                     scan_start;
    cand_desc_t [NUM_CAND-1:0]     cands;
  } occ_config_t;

  // ==========================================================================
  // CCE store
  // ==========================================================================

  localparam int unsigned STORE_LLRS      = 16384;
  localparam int unsigned WORD_LLRS       = 8;
  localparam int unsigned STORE_WORDS     = STORE_LLRS / WORD_LLRS;  // 2,048
  localparam int unsigned STORE_WORD_W    = WORD_LLRS * STORE_LLR_W;  // 48
  localparam int unsigned STORE_ADDR_W    = 11;
  localparam int unsigned STORE_LLR_IDX_W = 15;  // LLR index or count, 0 to 16,384
  localparam int unsigned NUM_BUFS        = 2;

  typedef logic [WORD_LLRS-1:0][STORE_LLR_W-1:0] store_word_t;

  // ==========================================================================
  // Rate-matching modes and node labels
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_REPEAT  = 2'd0,
    MODE_PUNCTURE = 2'd1,
    MODE_SHORTEN = 2'd2
  } rm_mode_e;

  typedef enum logic [2:0] {
    LABEL_GENERIC = 3'd0,
    LABEL_RATE0   = 3'd1,
    LABEL_RATE1   = 3'd2,
    LABEL_REP     = 3'd3,
    LABEL_SPC     = 3'd4
  } node_label_e;

  // Leaf processors. RATE1 and SPC leaves hold at most LEAF_MAX bits.
  typedef enum logic [2:0] {
    LEAF_RATE0 = 3'd0,
    LEAF_BIT   = 3'd1,
    LEAF_REP   = 3'd2,
    LEAF_RATE1 = 3'd3,
    LEAF_SPC   = 3'd4
  } leaf_kind_e;

  localparam int unsigned LEAF_LOG_MAX = 5;  // log2 of LEAF_MAX

  // ==========================================================================
  // Job descriptor: scheduler to rate recovery to core
  // ==========================================================================

  typedef struct packed {
    logic [OCC_W-1:0]           occasion;
    logic [CAND_W-1:0]          cand;       // lowest merged candidate, or scan job
    logic [NUM_CAND-1:0]        merged;     // merged candidates (ue)
    logic [AL_LOG2_W-1:0]       al_log2;
    logic [CCE_W-1:0]           first_cce;
    logic [SIZE_IDX_W-1:0]      size_idx;
    logic [A_W-1:0]             a;
    logic [E_W-1:0]             e;
    logic [STORE_LLR_IDX_W-1:0] llr_start;  // first LLR in the CCE store
    logic                       buffer;     // CCE store buffer
    logic [CORE_W-1:0]          core;
    rnti_table_t                rntis;
    logic [MARGIN_W-2:0]        threshold;  // scan
  } job_t;

  // Code parameters found by rate recovery
  typedef struct packed {
    logic [LOG_N_W-1:0] n_log2;
    logic [K_W-1:0]     k;
    rm_mode_e           mode;
  } code_t;

  typedef struct packed {
    job_t  job;
    code_t code;
  } core_job_t;

  // ==========================================================================
  // Front-end units: scheduler, rate recovery and registers
  // ==========================================================================

  localparam int unsigned LOG_WORD_LLRS = $clog2(WORD_LLRS);
  localparam int unsigned END_STATUS_W  = 16;  // end-record status flags
  localparam int unsigned END_COUNT_W   = 8;   // end-record decode counts
  localparam int unsigned CCE_LLRS_STEP = 4;
  localparam int unsigned COUNTER_W     = 32;

  // End-record queue entry. The occasion number is the slot, and the skipped
  // job count, whose width is a parameter of the queue, is held beside it.
  typedef struct packed {
    logic [END_STATUS_W-1:0] status;
    logic [END_COUNT_W-1:0]  decodes;
    logic [END_COUNT_W-1:0]  early;
    logic [NUM_CAND-1:0]     skipped;
    logic [NUM_CAND-1:0]     invalid;
  } sched_endq_entry_t;

  // Rate-recovery job slot
  typedef enum logic [1:0] {
    RATREC_SLOT_EMPTY  = 2'd0,
    RATREC_SLOT_CODE   = 2'd1,
    RATREC_SLOT_PARAMS = 2'd2,
    RATREC_SLOT_READY  = 2'd3
  } ratrec_slot_e;

  // Register selected by an APB address
  typedef struct packed {
    logic id;
    logic build;
    logic ctrl;
    logic go;
    logic status;
    logic irq_status;
    logic irq_enable;
    logic occasion;
    logic cce_llrs;
    logic n_cce;
    logic fill_len0;
    logic fill_len1;
    logic size;
    logic rnti;
    logic scan_al;
    logic scan_size;
    logic scan_threshold;
    logic scan_start;
    logic ring_base;
    logic ring_size;
    logic ring_wr;
    logic ring_rd;
    logic ring_watermark;
    logic counter;
    logic cand;
  } regs_select_t;

  // ==========================================================================
  // Rate recovery to core: channel buffer load
  // ==========================================================================

  localparam int unsigned CHAN_LLRS   = 16;
  localparam int unsigned CHAN_WORDS  = N_MAX / CHAN_LLRS;  // 32
  localparam int unsigned CHAN_ADDR_W = 5;

  typedef logic [CHAN_LLRS-1:0][LLR_W-1:0] chan_word_t;

  // Combining buffer inside rate recovery, one CCE store word per entry
  localparam int unsigned CBUF_WORDS  = N_MAX / WORD_LLRS;  // 64
  localparam int unsigned CBUF_ADDR_W = 6;

  typedef logic [WORD_LLRS-1:0][LLR_W-1:0] cbuf_word_t;

  // ==========================================================================
  // Core internals: selection, leaf and CRC interfaces
  // ==========================================================================

  typedef enum logic [1:0] {
    LIST_OP_ADD    = 2'd0,  // add delta0 to every active path, no selection
    LIST_OP_SELECT = 2'd1   // two candidates per active path, select L
  } list_op_e;

  // An unchained request gives slot p its deltas in entry p. A chained
  // request gives them in entry 2p + c, the source candidate of the round in
  // flight, and is taken in that round's broadcast cycle.
  typedef struct packed {
    list_op_e                       op;
    logic                           chain;
    logic [2*L-1:0][METRIC_W-1:0]   delta0;  // choice 0: bit 0 or unflipped
    logic [2*L-1:0][METRIC_W-1:0]   delta1;  // choice 1: bit 1 or flipped
  } list_req_t;

  // Survivor-to-parent map, broadcast in the cycle it takes effect
  typedef struct packed {
    logic [L-1:0]             active;
    logic [L-1:0][SLOT_W-1:0] parent;
    logic [L-1:0]             choice;
  } sel_bcast_t;

  // Lag of the CRC check: cycles from a leaf to its flag answer, and the
  // selection rounds the walk can make after the leaf that flagged every path
  localparam int unsigned CRC_LAG_MAX    = 13;
  localparam int unsigned CRC_LAG_ROUNDS = (CRC_LAG_MAX + 1) / 2 + 1;  // 8

  // Information bits of a finished leaf, per slot after the leaf's last round
  localparam int unsigned LEAF_INFO_MAX = 32;
  localparam int unsigned LEAF_INFO_W   = 6;

  typedef struct packed {
    logic [LEAF_INFO_W-1:0]             count;  // 0 to 32
    logic [L-1:0][LEAF_INFO_MAX-1:0]    u;      // bit 0 is the first decided
    logic                               last;   // last leaf of the decode
  } leaf_info_t;

  // ==========================================================================
  // Core unit states and widths
  // ==========================================================================

  // Channel buffer, one state per buffer
  typedef enum logic [2:0] {
    CHANBUF_FREE   = 3'd0,
    CHANBUF_LOAD   = 3'd1,
    CHANBUF_SETUP  = 3'd2,
    CHANBUF_READY  = 3'd3,
    CHANBUF_DECODE = 3'd4
  } chanbuf_state_e;

  // Tree walk
  typedef enum logic [2:0] {
    SC_CTRL_IDLE      = 3'd0,
    SC_CTRL_RUN       = 3'd1,
    SC_CTRL_WAIT_LEAF = 3'd2,
    SC_CTRL_WAIT_FLAG = 3'd3,
    SC_CTRL_DRAIN     = 3'd4,
    SC_CTRL_STOP      = 3'd5,
    SC_CTRL_END       = 3'd6
  } sc_ctrl_state_e;

  // Entry of the least-reliable search in RATE1 and SPC leaves, ordered by
  // out, then mag
  typedef struct packed {
    logic                    out;  // taken, or past the leaf
    logic [LLR_MAG_W-1:0]    mag;
    logic [LEAF_LOG_MAX-1:0] pos;
  } sc_order_entry_t;

  // CRC final choice
  typedef enum logic [1:0] {
    CRC_FIN_IDLE   = 2'd0,
    CRC_FIN_RANK   = 2'd1,
    CRC_FIN_MARGIN = 2'd2,
    CRC_FIN_READY  = 2'd3
  } crc_fin_state_e;

  // RNTI table slot of a detection
  localparam int unsigned RNTI_SLOT_W = $clog2(NUM_RNTI);

  // ==========================================================================
  // Core result, latched at the final choice
  // ==========================================================================

  typedef struct packed {
    job_t                   job;
    logic                   detected;
    logic                   early;
    logic [RNTI_SLOT_W-1:0] rnti_slot;
    logic [RNTI_W-1:0]      rnti;
    margin_t                margin;
    logic [A_MAX-1:0]       payload;  // bit i is a_i
  } core_result_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  localparam int unsigned RECORD_BYTES = 64;
  localparam int unsigned RECORD_W     = 512;
  localparam int unsigned AXI_DATA_W   = 128;
  localparam int unsigned AXI_ADDR_W   = 32;
  localparam int unsigned AXI_ID_W     = 4;
  localparam int unsigned RECORD_BEATS = RECORD_W / AXI_DATA_W;  // 4
  localparam int unsigned RING_IDX_W   = 16;

  typedef enum logic [7:0] {
    REC_UE_DET   = 8'h01,
    REC_SCAN_DET = 8'h02,
    REC_END      = 8'h03
  } record_type_e;

  // End-record status flags
  localparam int unsigned END_CANCELLED  = 0;  // GO replaced while pending
  localparam int unsigned END_ABANDONED  = 1;  // stopped by a newer occasion
  localparam int unsigned END_ABORTED    = 2;  // stopped by CTRL.ABORT
  localparam int unsigned END_SHORT_FILL = 3;  // a job lay past the fill
  localparam int unsigned END_SCAN_LIMIT = 4;  // more than 96 scan jobs
  localparam int unsigned END_REUSED     = 5;  // started by a reuse GO

  // Record words, 16 x 32 bits, word 0 in the lowest address
  typedef logic [15:0][31:0] record_t;

  // ==========================================================================
  // Result FIFO entries: cores and scheduler to DMA
  // ==========================================================================

  typedef struct packed {
    logic [OCC_W-1:0]        occasion;
    logic [END_STATUS_W-1:0] status;
    logic [END_COUNT_W-1:0]  decodes;
    logic [END_COUNT_W-1:0]  early;
    logic [NUM_CAND-1:0]     skipped;   // ue mask; scan: count, zero-extended
    logic [NUM_CAND-1:0]     invalid;   // ue mask; scan: count, zero-extended
    scan_pos_t               scan_next; // scan: first position not searched
  } end_info_t;

  // ==========================================================================
  // Counter increments to the register file
  // ==========================================================================

  // Jobs skipped in one occasion: at most 192 (ue) or 1,036 scan positions
  localparam int unsigned SKIPPED_W = 11;

  typedef struct packed {
    logic                 decode;
    logic                 early;
    logic                 detection;
    logic [SKIPPED_W-1:0] skipped;  // jobs skipped, added at the end record
    logic                 dropped;  // beat dropped by ingress
    logic                 fill_abandoned;
  } count_inc_t;

  // ==========================================================================
  // APB and register map
  // ==========================================================================

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  localparam logic [APB_ADDR_W-1:0] REG_ID             = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD          = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL           = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_GO             = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS         = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS     = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE     = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_OCCASION       = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CCE_LLRS       = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_N_CCE          = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FILL_LEN0      = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FILL_LEN1      = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SIZE0          = 12'h030;  // to 0x03C
  localparam logic [APB_ADDR_W-1:0] REG_RNTI0          = 12'h040;  // to 0x04C
  localparam logic [APB_ADDR_W-1:0] REG_SCAN_AL_MASK   = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SCAN_SIZE_MASK = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SCAN_THRESHOLD = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_SCAN_START     = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE      = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE      = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WR        = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RD        = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WATERMARK = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DECODES    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_EARLY      = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SKIPPED    = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DETECTIONS = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROPPED    = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ABANDONED  = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_CAND0          = 12'h100;  // to 0x1BC

  // CTRL fields
  localparam int unsigned CTRL_ABORT    = 0;
  localparam int unsigned CTRL_HALT     = 1;
  localparam int unsigned CTRL_DISCARD0 = 2;
  localparam int unsigned CTRL_DISCARD1 = 3;

  // BUILD fields
  localparam int unsigned BUILD_VARIANT     = 0;  // 1 in the scan build
  localparam int unsigned BUILD_CORES_LSB   = 1;
  localparam int unsigned BUILD_CORES_W     = 3;
  localparam int unsigned BUILD_VERSION_LSB = 16;

  // GO fields
  localparam int unsigned GO_BUFFER = 0;
  localparam int unsigned GO_REUSE  = 1;

  // RNTIn, CANDi and RING_BASE fields
  localparam int unsigned RNTI_VALID     = 31;
  localparam int unsigned CAND_CCE_LSB   = 0;
  localparam int unsigned CAND_AL_LSB    = 8;
  localparam int unsigned CAND_SIZES_LSB = 12;
  localparam int unsigned RING_BASE_LSB  = $clog2(RECORD_BYTES);

  // STATUS fields
  localparam int unsigned STATUS_BUSY       = 0;
  localparam int unsigned STATUS_PENDING    = 1;
  localparam int unsigned STATUS_VALID0     = 2;
  localparam int unsigned STATUS_VALID1     = 3;
  localparam int unsigned STATUS_OWNED0     = 4;
  localparam int unsigned STATUS_OWNED1     = 5;
  localparam int unsigned STATUS_FILL_DONE0 = 6;
  localparam int unsigned STATUS_FILL_DONE1 = 7;
  localparam int unsigned STATUS_FILLING0   = 8;
  localparam int unsigned STATUS_FILLING1   = 9;
  localparam int unsigned STATUS_AXI_IDLE   = 10;
  localparam int unsigned STATUS_RING_FULL  = 11;
  localparam int unsigned STATUS_GO_FULL    = 12;
  localparam int unsigned STATUS_HALTED     = 13;

  // IRQ fields
  localparam int unsigned IRQ_OCC_DONE  = 0;
  localparam int unsigned IRQ_WATERMARK = 1;
  localparam int unsigned IRQ_ERROR     = 2;
  localparam int unsigned IRQ_OVERFLOW  = 3;
  localparam int unsigned IRQ_DROPPED   = 4;
  localparam int unsigned IRQ_W         = 5;

  // End records that may wait behind the running occasion
  localparam int unsigned END_QUEUE_DEPTH = 4;

  // Result FIFO between the cores, the scheduler and the DMA
  localparam int unsigned RESULT_FIFO_DEPTH = 4;

  // verilog_format: on

  // ==========================================================================
  // Mask helpers
  // ==========================================================================

  // Lowest payload-size index set in a size mask, 0 for an empty mask
  function automatic logic [SIZE_IDX_W-1:0] lowest_size(logic [NUM_SIZES-1:0] mask);
    logic [SIZE_IDX_W-1:0] index;
    index = '0;
    for (int i = NUM_SIZES - 1; i >= 0; i--) begin
      if (mask[i]) index = SIZE_IDX_W'(i);
    end
    return index;
  endfunction

  // Cycles of an f/g step whose parent node has size 2^stage
  function automatic int unsigned step_chunks(int unsigned stage);
    return (stage - 1 > $clog2(LANE_ELEMS)) ? 2 ** (stage - 1 - $clog2(LANE_ELEMS)) : 1;
  endfunction

  // Highest AL log2 set in an AL mask, 0 for an empty mask
  function automatic logic [AL_LOG2_W-1:0] highest_al(logic [NUM_AL-1:0] mask);
    logic [AL_LOG2_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NUM_AL; i++) begin
      if (mask[i]) index = AL_LOG2_W'(i);
    end
    return index;
  endfunction

endpackage

// ============================================================================
// bng_top_reg_tests.svh : register header, register access and counter tests
// ============================================================================

// One row of the register table of the interface document, typed in here
class bng_reg_row;

  string       name;
  int unsigned offset;
  int unsigned header_offset;
  string       kind;
  int unsigned reset;
  int unsigned read_mask;
  bit          scan_only;
  bit          ue_only;

  function new(string name, int unsigned offset, int unsigned header_offset, string kind,
               int unsigned reset, int unsigned read_mask, bit scan_only = 1'b0, bit ue_only = 1'b0);
    this.name = name;
    this.offset = offset;
    this.header_offset = header_offset;
    this.kind = kind;
    this.reset = reset;
    this.read_mask = read_mask;
    this.scan_only = scan_only;
    this.ue_only = ue_only;
  endfunction

  function bit present(bit scan_build);
    return scan_build ? !ue_only : !scan_only;
  endfunction

endclass

class bng_top_reg_tests;

  localparam int unsigned RingBase = 32'hA000_0000;
  localparam int RntiUe = 'h4601;

  // Reset value of BUILD without its build bit and core count
  localparam int unsigned BuildVersion = 32'h0100_0000;

  bng_top_env       env;
  bng_firmware      fw;
  bng_scan_firmware sfw;
  bng_apb_host      apb;
  bng_rng           rng;
  bit               scan_build;
  int               occasion_timeout;
  bng_reg_row       rows[$];

  function new(bng_top_env env, longint unsigned seed, bit scan_build);
    this.env = env;
    this.scan_build = scan_build;
    fw = env.fw;
    apb = env.apb;
    sfw = env.sfw;
    rng = new(seed ^ 64'h7265_6773);
    occasion_timeout = plusarg_int("OCC_TIMEOUT", 400000);
    fill_rows();
  endfunction

  static function bit has(string name);
    case (name)
      "reg_header", "reg_errors", "counters", "counter_clear": return 1'b1;
      "irq_clear", "ring_race", "ctrl_race", "halt_pressure", "go_race", "ctrl_read": return 1'b1;
      "reset_apb", "ring_resize", "discard_fill", "go_handoff":                        return 1'b1;
      "reg_access", "fill_status", "go_discard", "discard_owned":                      return 1'b1;
      "abort_discard", "counter_saturate":                                             return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run(string name);
    // Occasions of the scan build are checked by the scan firmware, whose
    // watchdog ends the test when an occasion overruns
    if (scan_build) begin
      fw.serve = 1'b0;
      env.scan_scored = 1'b1;
      sfw.serve = 1'b1;
      fork
        sfw.run();
      join_none
      fork
        begin
          fork
            dispatch(name);
            sfw.watch();
          join_any
          disable fork;
        end
      join
      bng_log::note($sformatf("scan: longest occasion wait %0d cycles, limit %0d", sfw.longest_wait,
                              sfw.occasion_limit));
    end else begin
      dispatch(name);
    end

    if (sfw.expected.size() != 0)
      bng_log::error($sformatf("%0d scan occasions still open at the end", sfw.expected.size()));
  endtask

  task automatic dispatch(string name);
    case (name)
      "reg_header":    t_header();
      "reg_errors":    t_errors();
      "counters":      t_counters();
      "counter_clear": t_counter_clear();
      "irq_clear":     t_irq_clear();
      "ring_race":     t_ring_race();
      "ctrl_race":     t_ctrl_race();
      "halt_pressure": t_halt_pressure();
      "go_race":       t_go_race();
      "ctrl_read":     t_ctrl_read();
      "reset_apb":     t_reset_apb();
      "ring_resize":   t_ring_resize();
      "discard_fill":  t_discard_fill();
      "go_handoff":    t_go_handoff();
      "reg_access":    t_reg_access();
      "fill_status":   t_fill_status();
      "go_discard":    t_go_discard();
      "discard_owned": t_discard_owned();
      "abort_discard": t_abort_discard();
      "counter_saturate": t_counter_saturate();
      default:         $fatal(1, "unknown register test %s", name);
    endcase
  endtask

  // ==========================================================================
  // Register table
  // ==========================================================================

  // Offsets, types, reset values and readable bits as the interface
  // document gives them, beside the header's offset of the same register
  function void fill_rows();
    add("ID", 'h000, BNG_REG_ID, "RO", 'h424E_4753, '1);
    add("BUILD", 'h004, BNG_REG_BUILD, "RO", BuildVersion, '1);
    add("CTRL", 'h008, BNG_REG_CTRL, "mix", 0, 'h0000_0002);
    add("GO", 'h00C, BNG_REG_GO, "WO", 0, 0);
    add("STATUS", 'h010, BNG_REG_STATUS, "RO", 'h0000_0C00, '1);
    add("IRQ_STATUS", 'h014, BNG_REG_IRQ_STATUS, "mix", 0, '1);
    add("IRQ_ENABLE", 'h018, BNG_REG_IRQ_ENABLE, "RW", 0, 'h0000_001F);
    add("OCCASION", 'h01C, BNG_REG_OCCASION, "RO", 0, '1);
    add("CCE_LLRS", 'h020, BNG_REG_CCE_LLRS, "RW", 108, 'h0000_00FF);
    add("N_CCE", 'h024, BNG_REG_N_CCE, "RW", 0, 'h0000_00FF);
    add("FILL_LEN0", 'h028, BNG_REG_FILL_LEN0, "RO", 0, '1);
    add("FILL_LEN1", 'h02C, BNG_REG_FILL_LEN1, "RO", 0, '1);
    for (int n = 0; n < 4; n++)
      add($sformatf("SIZE%0d", n), 'h030 + 4 * n, BNG_REG_SIZE0 + 4 * n, "RW", 12, 'h0000_00FF);
    for (int n = 0; n < 4; n++)
      add($sformatf("RNTI%0d", n), 'h040 + 4 * n, BNG_REG_RNTI0 + 4 * n, "RW", 0, 'h8000_FFFF, 1'b0, 1'b1);
    add("SCAN_AL_MASK", 'h050, BNG_REG_SCAN_AL_MASK, "RW", 'h1F, 'h0000_001F, 1'b1);
    add("SCAN_SIZE_MASK", 'h054, BNG_REG_SCAN_SIZE_MASK, "RW", 'h1, 'h0000_000F, 1'b1);
    add("SCAN_THRESHOLD", 'h058, BNG_REG_SCAN_THRESHOLD, "RW", 0, 'h0000_7FFF, 1'b1);
    add("SCAN_START", 'h05C, BNG_REG_SCAN_START, "RW", 'h1000, 'h0000_1FFF, 1'b1);
    add("RING_BASE", 'h060, BNG_REG_RING_BASE, "RW", 0, 'hFFFF_FFC0);
    add("RING_SIZE", 'h064, BNG_REG_RING_SIZE, "RW", 0, 'h0000_FFFF);
    add("RING_WR", 'h068, BNG_REG_RING_WR, "RO", 0, '1);
    add("RING_RD", 'h06C, BNG_REG_RING_RD, "RW", 0, 'h0001_FFFF);
    add("RING_WATERMARK", 'h070, BNG_REG_RING_WATERMARK, "RW", 0, 'h0000_FFFF);
    add("CNT_DECODES", 'h080, BNG_REG_CNT_DECODES, "RC", 0, '1);
    add("CNT_EARLY", 'h084, BNG_REG_CNT_EARLY, "RC", 0, '1);
    add("CNT_SKIPPED", 'h088, BNG_REG_CNT_SKIPPED, "RC", 0, '1);
    add("CNT_DETECTIONS", 'h08C, BNG_REG_CNT_DETECTIONS, "RC", 0, '1);
    add("CNT_DROPPED", 'h090, BNG_REG_CNT_DROPPED, "RC", 0, '1);
    add("CNT_ABANDONED", 'h094, BNG_REG_CNT_ABANDONED, "RC", 0, '1);
    for (int n = 0; n < 48; n++)
      add($sformatf("CAND%0d", n), 'h100 + 4 * n, BNG_REG_CAND0 + 4 * n, "RW", 0, 'h0000_F7FF, 1'b0, 1'b1);
  endfunction

  local function void add(string name, int unsigned offset, int unsigned header_offset, string kind,
                          int unsigned reset, int unsigned read_mask, bit scan_only = 1'b0,
                          bit ue_only = 1'b0);
    bng_reg_row row = new(name, offset, header_offset, kind, reset, read_mask, scan_only, ue_only);
    rows.push_back(row);
  endfunction

  function bit mapped(int unsigned offset);
    foreach (rows[k]) if (rows[k].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Header against the document
  // ==========================================================================

  local function void same(string what, int unsigned header, int unsigned document);
    if (header != document)
      bng_log::error($sformatf("sw/bng_regs.h %s is %08h, the interface document gives %08h", what, header,
                               document));
  endfunction

  local function int unsigned bits(int msb, int lsb);
    return int'((64'd1 << (msb + 1)) - (64'd1 << lsb));
  endfunction

  function void check_header();
    foreach (rows[k]) same({rows[k].name, " offset"}, rows[k].header_offset, rows[k].offset);

    same("ID value", BNG_ID_VALUE, 'h424E_4753);
    same("version", BNG_VERSION, 'h0100);
    same("STATUS reset", BNG_RESET_STATUS, 'h0000_0C00);
    same("CCE_LLRS reset", BNG_RESET_CCE_LLRS, 108);
    same("SIZE reset", BNG_RESET_SIZE, 12);
    same("SCAN_AL_MASK reset", BNG_RESET_SCAN_AL_MASK, 'h1F);
    same("SCAN_SIZE_MASK reset", BNG_RESET_SCAN_SIZE_MASK, 'h1);

    // Limits
    same("candidates", BNG_NUM_CAND, 48);
    same("sizes", BNG_NUM_SIZES, 4);
    same("RNTIs", BNG_NUM_RNTI, 4);
    same("buffers", BNG_NUM_BUFS, 2);
    same("cores", BNG_NUM_CORES_MAX, 2);
    same("scan jobs", BNG_SCAN_JOBS, 96);
    same("end queue depth", BNG_END_QUEUE_DEPTH, 4);
    same("store LLRs", BNG_STORE_LLRS, 16384);
    same("smallest A", BNG_A_MIN, 12);
    same("largest A", BNG_A_MAX, 140);
    same("CRC length", BNG_CRC_LEN, 24);
    same("largest AL log2", BNG_AL_LOG2_MAX, 4);
    same("largest N_CCE", BNG_N_CCE_MAX, 135);
    same("smallest CCE_LLRS", BNG_CCE_LLRS_MIN, 16);
    same("largest CCE_LLRS", BNG_CCE_LLRS_MAX, 128);
    same("CCE_LLRS step", BNG_CCE_LLRS_STEP, 4);
    same("record bytes", BNG_RECORD_BYTES, 64);
    same("record words", BNG_RECORD_WORDS, 16);

    // Register fields
    same("BUILD build", BNG_BUILD_SCAN_MASK, bits(0, 0));
    same("BUILD build shift", BNG_BUILD_SCAN_SHIFT, 0);
    same("BUILD cores", BNG_BUILD_CORES_MASK, bits(3, 1));
    same("BUILD cores shift", BNG_BUILD_CORES_SHIFT, 1);
    same("BUILD version", BNG_BUILD_VERSION_MASK, bits(31, 16));
    same("BUILD version shift", BNG_BUILD_VERSION_SHIFT, 16);
    same("BUILD ue value", BNG_BUILD_UE, 0);
    same("BUILD scan value", BNG_BUILD_SCAN, 1);
    same("CTRL.ABORT", BNG_CTRL_ABORT, bits(0, 0));
    same("CTRL.HALT", BNG_CTRL_HALT, bits(1, 1));
    same("CTRL.DISCARD0", BNG_CTRL_DISCARD0, bits(2, 2));
    same("CTRL.DISCARD1", BNG_CTRL_DISCARD1, bits(3, 3));
    same("GO.BUFFER", BNG_GO_BUFFER_MASK, bits(0, 0));
    same("GO.BUFFER shift", BNG_GO_BUFFER_SHIFT, 0);
    same("GO.REUSE", BNG_GO_REUSE, bits(1, 1));
    same("STATUS.BUSY", BNG_STATUS_BUSY, bits(0, 0));
    same("STATUS.PENDING", BNG_STATUS_PENDING, bits(1, 1));
    same("STATUS.VALID0", BNG_STATUS_VALID0, bits(2, 2));
    same("STATUS.VALID1", BNG_STATUS_VALID1, bits(3, 3));
    same("STATUS.OWNED0", BNG_STATUS_OWNED0, bits(4, 4));
    same("STATUS.OWNED1", BNG_STATUS_OWNED1, bits(5, 5));
    same("STATUS.FILL_DONE0", BNG_STATUS_FILL_DONE0, bits(6, 6));
    same("STATUS.FILL_DONE1", BNG_STATUS_FILL_DONE1, bits(7, 7));
    same("STATUS.FILLING0", BNG_STATUS_FILLING0, bits(8, 8));
    same("STATUS.FILLING1", BNG_STATUS_FILLING1, bits(9, 9));
    same("STATUS.AXI_IDLE", BNG_STATUS_AXI_IDLE, bits(10, 10));
    same("STATUS.RING_FULL", BNG_STATUS_RING_FULL, bits(11, 11));
    same("STATUS.GO_FULL", BNG_STATUS_GO_FULL, bits(12, 12));
    same("STATUS.HALTED", BNG_STATUS_HALTED, bits(13, 13));
    same("IRQ OCC_DONE", BNG_IRQ_OCC_DONE, bits(0, 0));
    same("IRQ WATERMARK", BNG_IRQ_WATERMARK, bits(1, 1));
    same("IRQ ERROR", BNG_IRQ_ERROR, bits(2, 2));
    same("IRQ OVERFLOW", BNG_IRQ_OVERFLOW, bits(3, 3));
    same("IRQ DROPPED", BNG_IRQ_DROPPED, bits(4, 4));
    same("IRQ all", BNG_IRQ_ALL, bits(4, 0));
    same("IRQ W1C bits", BNG_IRQ_W1C, bits(4, 2) | bits(0, 0));
    same("OCCASION", BNG_OCCASION_MASK, bits(15, 0));
    same("CCE_LLRS", BNG_CCE_LLRS_MASK, bits(7, 0));
    same("N_CCE", BNG_N_CCE_MASK, bits(7, 0));
    same("FILL_LEN", BNG_FILL_LEN_MASK, bits(14, 0));
    same("SIZE", BNG_SIZE_MASK, bits(7, 0));
    same("RNTI value", BNG_RNTI_VALUE_MASK, bits(15, 0));
    same("RNTI value shift", BNG_RNTI_VALUE_SHIFT, 0);
    same("RNTI valid", BNG_RNTI_VALID, bits(31, 31));
    same("SCAN_AL_MASK", BNG_SCAN_AL_MASK_MASK, bits(4, 0));
    same("SCAN_SIZE_MASK", BNG_SCAN_SIZE_MASK_MASK, bits(3, 0));
    same("SCAN_THRESHOLD", BNG_SCAN_THRESHOLD_MASK, bits(14, 0));
    same("scan position size", BNG_SCAN_POS_SIZE_MASK, bits(1, 0));
    same("scan position size shift", BNG_SCAN_POS_SIZE_SHIFT, 0);
    same("scan position CCE", BNG_SCAN_POS_CCE_MASK, bits(9, 2));
    same("scan position CCE shift", BNG_SCAN_POS_CCE_SHIFT, 2);
    same("scan position AL", BNG_SCAN_POS_AL_MASK, bits(12, 10));
    same("scan position AL shift", BNG_SCAN_POS_AL_SHIFT, 10);
    same("scan position", BNG_SCAN_POS_MASK, bits(12, 0));
    same("RING_BASE", BNG_RING_BASE_MASK, bits(31, 6));
    same("RING_SIZE", BNG_RING_SIZE_MASK, bits(15, 0));
    same("RING_WATERMARK", BNG_RING_WATERMARK_MASK, bits(15, 0));
    same("ring index", BNG_RING_IDX_MASK, bits(15, 0));
    same("ring index shift", BNG_RING_IDX_SHIFT, 0);
    same("ring wrap", BNG_RING_WRAP, bits(16, 16));
    same("ring pointer", BNG_RING_PTR_MASK, bits(16, 0));
    same("CAND CCE", BNG_CAND_CCE_MASK, bits(7, 0));
    same("CAND CCE shift", BNG_CAND_CCE_SHIFT, 0);
    same("CAND AL", BNG_CAND_AL_MASK, bits(10, 8));
    same("CAND AL shift", BNG_CAND_AL_SHIFT, 8);
    same("CAND sizes", BNG_CAND_SIZES_MASK, bits(15, 12));
    same("CAND sizes shift", BNG_CAND_SIZES_SHIFT, 12);

    // Record fields
    same("record type ue", BNG_REC_TYPE_UE_DET, 'h01);
    same("record type scan", BNG_REC_TYPE_SCAN_DET, 'h02);
    same("record type end", BNG_REC_TYPE_END, 'h03);
    same("record header word", BNG_REC_W_HEADER, 0);
    same("record type", BNG_REC_TYPE_MASK, bits(7, 0));
    same("record type shift", BNG_REC_TYPE_SHIFT, 0);
    same("record occasion", BNG_REC_OCCASION_MASK, bits(31, 16));
    same("record occasion shift", BNG_REC_OCCASION_SHIFT, 16);
    same("detection job word", BNG_DET_W_JOB, 1);
    same("detection candidate", BNG_DET_CAND_MASK, bits(5, 0));
    same("detection candidate shift", BNG_DET_CAND_SHIFT, 0);
    same("detection scan job", BNG_DET_SCAN_JOB_MASK, bits(6, 0));
    same("detection scan job shift", BNG_DET_SCAN_JOB_SHIFT, 0);
    same("detection AL", BNG_DET_AL_MASK, bits(10, 8));
    same("detection AL shift", BNG_DET_AL_SHIFT, 8);
    same("detection CCE", BNG_DET_CCE_MASK, bits(23, 16));
    same("detection CCE shift", BNG_DET_CCE_SHIFT, 16);
    same("detection core", BNG_DET_CORE_MASK, bits(24, 24));
    same("detection core shift", BNG_DET_CORE_SHIFT, 24);
    same("detection size index", BNG_DET_SIZE_IDX_MASK, bits(27, 26));
    same("detection size index shift", BNG_DET_SIZE_IDX_SHIFT, 26);
    same("detection size word", BNG_DET_W_SIZE, 2);
    same("detection A", BNG_DET_A_MASK, bits(7, 0));
    same("detection A shift", BNG_DET_A_SHIFT, 0);
    same("detection RNTI slot", BNG_DET_RNTI_SLOT_MASK, bits(17, 16));
    same("detection RNTI slot shift", BNG_DET_RNTI_SLOT_SHIFT, 16);
    same("detection RNTI word", BNG_DET_W_RNTI, 3);
    same("detection RNTI", BNG_DET_RNTI_MASK, bits(15, 0));
    same("detection RNTI shift", BNG_DET_RNTI_SHIFT, 0);
    same("detection margin", BNG_DET_MARGIN_MASK, bits(31, 16));
    same("detection margin shift", BNG_DET_MARGIN_SHIFT, 16);
    same("detection merged word 0", BNG_DET_W_MERGED_LO, 4);
    same("detection merged word 1", BNG_DET_W_MERGED_HI, 5);
    same("detection merged high bits", BNG_DET_MERGED_HI_MASK, bits(15, 0));
    same("detection payload word", BNG_DET_W_PAYLOAD, 8);
    same("detection payload words", BNG_DET_PAYLOAD_WORDS, 5);
    same("end counts word", BNG_END_W_COUNTS, 1);
    same("end decodes", BNG_END_DECODES_MASK, bits(7, 0));
    same("end decodes shift", BNG_END_DECODES_SHIFT, 0);
    same("end early", BNG_END_EARLY_MASK, bits(15, 8));
    same("end early shift", BNG_END_EARLY_SHIFT, 8);
    same("end flags", BNG_END_FLAGS_MASK, bits(21, 16));
    same("end flags shift", BNG_END_FLAGS_SHIFT, 16);
    same("end CANCELLED", BNG_END_CANCELLED, bits(0, 0));
    same("end ABANDONED", BNG_END_ABANDONED, bits(1, 1));
    same("end ABORTED", BNG_END_ABORTED, bits(2, 2));
    same("end SHORT_FILL", BNG_END_SHORT_FILL, bits(3, 3));
    same("end SCAN_LIMIT", BNG_END_SCAN_LIMIT, bits(4, 4));
    same("end REUSED", BNG_END_REUSED, bits(5, 5));
    same("end skipped word 0", BNG_END_W_SKIPPED_LO, 2);
    same("end skipped word 1", BNG_END_W_SKIPPED_HI, 3);
    same("end invalid word 0", BNG_END_W_INVALID_LO, 4);
    same("end invalid word 1", BNG_END_W_INVALID_HI, 5);
    same("end mask high bits", BNG_END_MASK_HI_MASK, bits(15, 0));
    same("end scan skipped word", BNG_END_W_SCAN_SKIPPED, 2);
    same("end scan next word", BNG_END_W_SCAN_NEXT, 3);
    same("end scan invalid word", BNG_END_W_SCAN_INVALID, 4);
  endfunction

  // ==========================================================================
  // Register header test
  // ==========================================================================

  // Reads after reset, then write and read-back of every RW field with
  // random reserved bits
  task automatic t_header();
    int unsigned value;
    check_header();

    // After reset
    foreach (rows[k]) begin
      bng_reg_row row = rows[k];
      if (!row.present(scan_build)) begin
        apb.read(row.offset, value, 1'b1);
        continue;
      end
      apb.read(row.offset, value);
      if (row.name == "BUILD") begin
        int cores = (value & BNG_BUILD_CORES_MASK) >> BNG_BUILD_CORES_SHIFT;
        if ((value & ~BNG_BUILD_SCAN_MASK & ~BNG_BUILD_CORES_MASK) != row.reset ||
            (value & BNG_BUILD_SCAN_MASK) != 32'(scan_build) || cores != BNG_NUM_CORES_MAX)
          bng_log::error($sformatf("BUILD reads %08h in the %s build", value, scan_build ? "scan" : "ue"));
      end else if (value != row.reset) begin
        bng_log::error($sformatf("%s at %03h reads %08h after reset, expected %08h", row.name, row.offset,
                                 value, row.reset));
      end
    end

    // Enables alone raise no interrupt
    apb.write(BNG_REG_IRQ_ENABLE, 32'h0000_001F);
    repeat (4) @(negedge env.pvif.clk_i);
    if (env.pvif.irq !== 1'b0) bng_log::error("irq_o set with every enable and no status bit");
    apb.write(BNG_REG_IRQ_ENABLE, 0);

    // Read-back
    foreach (rows[k]) begin
      bng_reg_row row = rows[k];
      if (row.kind != "RW" || !row.present(scan_build)) continue;
      if (row.name == "RING_RD") continue;
      for (int round = 0; round < 3; round++) begin
        int unsigned data = legal_value(row, round) | (rng.next32() & ~row.read_mask);
        apb.write(row.offset, data);
        apb.expect_read(row.offset, data & row.read_mask);
      end
      apb.write(row.offset, row.reset);
      apb.expect_read(row.offset, row.reset);
    end

    // RING_RD with an empty ring takes only its own value
    apb.write(BNG_REG_RING_SIZE, 1000);
    apb.write(BNG_REG_RING_RD, rng.next32() & ~BNG_RING_PTR_MASK);
    apb.expect_read(BNG_REG_RING_RD, 0);
    apb.write(BNG_REG_RING_SIZE, 0);
    apb.expect_read(BNG_REG_RING_WR, 0);

    // CTRL keeps HALT only
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT | (rng.next32() & ~32'hF));
    apb.expect_read(BNG_REG_CTRL, BNG_CTRL_HALT);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_HALTED);
    apb.write(BNG_REG_CTRL, 0);
    apb.expect_read(BNG_REG_CTRL, 0);

    // Nothing above changed a counter
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    apb.expect_read(BNG_REG_CNT_SKIPPED, 0);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS);

  endtask

  // In-range field values: round 0 the largest, round 1 the smallest,
  // round 2 random
  function int unsigned legal_value(bng_reg_row row, int round);
    case (row.offset)
      BNG_REG_CCE_LLRS: return round == 0 ? 128 : round == 1 ? 16 : 16 + 4 * rng.range(0, 28);
      BNG_REG_N_CCE: return round == 0 ? 135 : round == 1 ? 0 : rng.range(0, 135);
      BNG_REG_SIZE0, BNG_REG_SIZE0 + 4, BNG_REG_SIZE0 + 8, BNG_REG_SIZE0 + 12:
      return round == 0 ? 140 : round == 1 ? 12 : rng.range(12, 140);
      BNG_REG_SCAN_START:
      return bng_scan_cfg::pos(round == 0 ? 4 : rng.range(0, 4), rng.range(0, 134), rng.range(0, 3));
      default: ;
    endcase
    if (row.offset >= BNG_REG_CAND0) begin
      if (round == 0) return row.read_mask & ~BNG_CAND_AL_MASK | BNG_AL_LOG2_MAX << BNG_CAND_AL_SHIFT;
      if (round == 1) return 0;
      return rng.next32() & row.read_mask & ~BNG_CAND_AL_MASK | rng.range(0, 4) << BNG_CAND_AL_SHIFT;
    end
    return round == 0 ? row.read_mask : round == 1 ? 0 : rng.next32() & row.read_mask;
  endfunction

  // ==========================================================================
  // PSLVERR
  // ==========================================================================

  task automatic refused_write(int unsigned offset, int unsigned data, int unsigned keep);
    apb.write(offset, data, 1'b1);
    if (mapped(offset & ~3) && (offset & 3) == 0) apb.expect_read(offset, keep);
  endtask

  task automatic t_errors();
    int unsigned value;
    int unsigned unmapped[$] = '{'h074, 'h078, 'h07C, 'h098, 'h0A0, 'h0FC, 'h1C0, 'h200, 'hFFC};
    int unsigned misaligned[$] = '{'h001, 'h002, 'h003, 'h021, 'h026, 'h043, 'h101, 'h1BE};
    int unsigned read_only[$] = '{BNG_REG_ID, BNG_REG_BUILD, BNG_REG_STATUS, BNG_REG_OCCASION,
                                   BNG_REG_FILL_LEN0, BNG_REG_FILL_LEN1, BNG_REG_RING_WR};
    int unsigned scan_regs[$] = '{BNG_REG_SCAN_AL_MASK, BNG_REG_SCAN_SIZE_MASK, BNG_REG_SCAN_THRESHOLD,
                                   BNG_REG_SCAN_START};
    int unsigned bad_llrs[$] = '{0, 12, 15, 17, 102, 129, 132, 255};
    int unsigned build;
    apb.read(BNG_REG_BUILD, build);

    // Unmapped and misaligned, both directions
    foreach (unmapped[k]) begin
      if (mapped(unmapped[k])) $fatal(1, "reg_errors: %03h is mapped", unmapped[k]);
      apb.write(unmapped[k], rng.next32(), 1'b1);
      apb.read(unmapped[k], value, 1'b1);
    end
    apb.write(BNG_REG_CCE_LLRS, 100);
    foreach (misaligned[k]) begin
      apb.write(misaligned[k], 'h40, 1'b1);
      apb.read(misaligned[k], value, 1'b1);
    end
    apb.expect_read(BNG_REG_CCE_LLRS, 100);
    apb.expect_read(BNG_REG_N_CCE, 0);
    if (!scan_build) begin
      apb.expect_read(BNG_REG_RNTI0, 0);
      apb.expect_read(BNG_REG_CAND0, 0);
    end

    // Read-only registers keep their value, and the write-only GO reads 0
    foreach (read_only[k]) begin
      int unsigned current;
      apb.read(read_only[k], current);
      refused_write(read_only[k], ~current, current);
    end
    apb.read(BNG_REG_GO, value);
    if (value != 0) bng_log::error($sformatf("GO reads %08h", value));
    apb.expect_read(BNG_REG_OCCASION, 0);

    // Out-of-range field values, with reserved bits never checked
    foreach (bad_llrs[k]) refused_write(BNG_REG_CCE_LLRS, bad_llrs[k], 100);
    apb.write(BNG_REG_CCE_LLRS, 'hABCD_0040);
    apb.expect_read(BNG_REG_CCE_LLRS, 'h40);
    apb.write(BNG_REG_N_CCE, 135);
    refused_write(BNG_REG_N_CCE, 136, 135);
    refused_write(BNG_REG_N_CCE, 255, 135);
    apb.write(BNG_REG_N_CCE, 'hFFFF_FF00);
    apb.expect_read(BNG_REG_N_CCE, 0);
    for (int n = 0; n < 4; n++) begin
      apb.write(BNG_REG_SIZE0 + 4 * n, 140);
      refused_write(BNG_REG_SIZE0 + 4 * n, 11, 140);
      refused_write(BNG_REG_SIZE0 + 4 * n, 141, 140);
      refused_write(BNG_REG_SIZE0 + 4 * n, 0, 140);
      apb.write(BNG_REG_SIZE0 + 4 * n, 'h5555_000C);
      apb.expect_read(BNG_REG_SIZE0 + 4 * n, 12);
    end
    if (!scan_build) begin
      apb.write(BNG_REG_CAND0 + 4 * 47, 'h9407);
      for (int al_log2 = 5; al_log2 < 8; al_log2++)
        refused_write(BNG_REG_CAND0 + 4 * 47, 'h9007 | al_log2 << BNG_CAND_AL_SHIFT, 'h9407);
      apb.write(BNG_REG_CAND0 + 4 * 47, 'hFFFF_0C00);
      apb.expect_read(BNG_REG_CAND0 + 4 * 47, 'h0400);
    end else begin
      apb.write(BNG_REG_SCAN_START, bng_scan_cfg::pos(3, 200, 2));
      for (int al_log2 = 5; al_log2 < 8; al_log2++)
        refused_write(BNG_REG_SCAN_START, bng_scan_cfg::pos(al_log2, 0, 0), bng_scan_cfg::pos(3, 200, 2));
      apb.write(BNG_REG_SCAN_START, 'hFFFF_0000 | bng_scan_cfg::pos(4, 255, 3));
      apb.expect_read(BNG_REG_SCAN_START, bng_scan_cfg::pos(4, 255, 3));
      apb.write(BNG_REG_SCAN_START, bng_scan_cfg::StartAll);
    end

    // RING_RD at or above RING_SIZE, or outside RING_RD to RING_WR
    refused_write(BNG_REG_RING_RD, 0, 0);
    apb.write(BNG_REG_RING_SIZE, 16);
    apb.write(BNG_REG_RING_RD, 0);
    refused_write(BNG_REG_RING_RD, 15 | BNG_RING_WRAP, 0);
    refused_write(BNG_REG_RING_RD, 3, 0);
    refused_write(BNG_REG_RING_RD, 16, 0);
    refused_write(BNG_REG_RING_RD, 'hFFFF | BNG_RING_WRAP, 0);
    apb.write(BNG_REG_RING_SIZE, 0);

    // IRQ_STATUS.WATERMARK ignores writes
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_WATERMARK);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);

    // Registers of the other build are refused and change nothing
    foreach (rows[k]) begin
      if (rows[k].present(scan_build)) continue;
      apb.write(rows[k].offset, rng.next32(), 1'b1);
      apb.read(rows[k].offset, value, 1'b1);
    end
    foreach (scan_regs[k]) begin
      if (!scan_build) continue;
      apb.write(scan_regs[k], 1);
      apb.expect_read(scan_regs[k], 1);
    end
    apb.expect_read(BNG_REG_BUILD, build);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS);

    ring_rd_between();
  endtask

  // RING_RD moves only between its own value and RING_WR. Records are left
  // in the ring, RING_RD is moved by hand, and the records are then handed
  // to the scoreboard in order.
  task automatic ring_rd_between();
    int unsigned wr;
    int records;
    longint unsigned limit;

    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_image image;
      bng_scan_expect occ;
      bng_fill request;
      cfg.n_cce = 8;
      cfg.sizes = '{40, 60, 100, 140};
      cfg.al_mask = 'b00100;
      image = new(cfg.n_cce * cfg.cce_llrs);
      image.noise(rng, 20);
      for (int k = 0; k < 2; k++)
        void'(image.place(4 * k * cfg.cce_llrs, 40, 4 * cfg.cce_llrs, 'h7100 + k, 1100 + k, 0.0, JobNoiseless));
      sfw.serve = 1'b0;
      sfw.identify(1'b1);
      sfw.setup_ring(RingBase, 8, 0, BNG_IRQ_OCC_DONE);
      env.fill_wait(0, image, request);
      sfw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
      records = occ.predicted_detections() + 1;
    end else begin
      bng_occ_cfg cfg = new();
      bng_image image;
      bng_expect occ;
      bng_fill request;
      cfg.n_cce = 8;
      cfg.sizes = '{40, 60, 100, 140};
      cfg.set_rnti(0, RntiUe);
      for (int i = 0; i < 3; i++) cfg.set_cand(i, 2 * i, 1, 'b0001);
      image = new(cfg.n_cce * cfg.cce_llrs);
      image.noise(rng, 20);
      for (int i = 0; i < 3; i++) image.place_cand(cfg, i, 0, RntiUe, 1110 + i);
      fw.serve = 1'b0;
      fw.identify();
      fw.setup_ring(RingBase, 8, 0, BNG_IRQ_OCC_DONE);
      env.fill_wait(0, image, request);
      fw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
      records = occ.predicted_detections() + 1;
    end
    if (records < 3) $fatal(1, "reg_errors: the occasion writes %0d records, the test needs 3", records);

    limit = env.pvif.cycle + longint'(occasion_timeout);
    do apb.read(BNG_REG_RING_WR, wr); while (wr != records && env.pvif.cycle < limit);
    if (wr != records) bng_log::error($sformatf("RING_WR reads %0d, %0d records expected", wr, records));

    refused_write(BNG_REG_RING_RD, records + 1, 0);
    apb.write(BNG_REG_RING_RD, 1);
    apb.expect_read(BNG_REG_RING_RD, 1);
    refused_write(BNG_REG_RING_RD, 0, 1);
    refused_write(BNG_REG_RING_RD, records | BNG_RING_WRAP, 1);
    apb.write(BNG_REG_RING_RD, records);
    apb.expect_read(BNG_REG_RING_RD, records);

    for (int r = 0; r < records; r++) begin
      int unsigned addr = RingBase + BNG_RECORD_BYTES * r;
      record_t record = env.memory.read_record(addr);
      if (scan_build) sfw.check_record(record);
      else fw.check_record(record, addr);
    end
    if (scan_build) begin
      sfw.ring_rd = records;
      sfw.serve = 1'b1;
      sfw.wait_closed(occasion_timeout);
    end else begin
      fw.ring_rd = records;
      fw.serve = 1'b1;
      fw.wait_closed(occasion_timeout);
    end
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Jobs of a cancelled ue occasion: every (candidate, size) pair
  function int ue_jobs(bng_occ_cfg cfg);
    int count = 0;
    for (int i = 0; i < NUM_CAND; i++) count += $countones(cfg.size_mask(i));
    return count;
  endfunction

  function int ue_early(bng_expect occ);
    int count = 0;
    foreach (occ.early[j]) count += occ.invalid[j] == 0 && occ.early[j];
    return count;
  endfunction

  task automatic expect_counters(string what, int decodes, int early, int skipped, int detections,
                                 int dropped, int abandoned);
    int unsigned seen[6];
    int expected[6] = '{decodes, early, skipped, detections, dropped, abandoned};
    string names[6] = '{"CNT_DECODES", "CNT_EARLY", "CNT_SKIPPED", "CNT_DETECTIONS", "CNT_DROPPED",
                        "CNT_ABANDONED"};
    for (int k = 0; k < 6; k++) begin
      apb.read(BNG_REG_CNT_DECODES + 4 * k, seen[k]);
      if (seen[k] != expected[k])
        bng_log::error($sformatf("%s: %s reads %0d, the model gives %0d", what, names[k], seen[k], expected[k]));
    end
  endtask

  task automatic t_counters();
    if (scan_build) counters_scan();
    else counters_ue();
    counters_stream();
    bng_log::note("counters: saturation at 2^32 - 1 is not reached from the ports in simulation");
  endtask

  task automatic counters_ue();
    bng_occ_cfg cfg = new();
    bng_image image;
    bng_image other;
    bng_expect occ;
    bng_expect waiting;
    bng_fill request;
    int decodes = 0;
    int early = 0;
    int skipped = 0;
    int detections = 0;
    fw.identify();
    fw.setup_ring(RingBase, 64, 0);

    cfg.n_cce = 32;
    cfg.sizes = '{40, 60, 100, 140};
    cfg.set_rnti(0, RntiUe);
    cfg.set_rnti(2, 'h0BAD);
    cfg.set_cand(0, 0, 3, 'b0011);
    cfg.set_cand(1, 8, 3, 'b0100);
    cfg.set_cand(2, 16, 2, 'b0001);
    cfg.set_cand(3, 16, 2, 'b0011);
    cfg.set_cand(4, 20, 1, 'b1000);
    cfg.set_cand(5, 22, 0, 'b0001);
    cfg.set_cand(6, 30, 2, 'b0001);
    image = new(cfg.n_cce * cfg.cce_llrs);
    image.noise(rng, 25);
    image.place_cand(cfg, 0, 1, RntiUe, 1001);
    image.place_cand(cfg, 2, 0, 'h0BAD, 1002);
    image.place_cand(cfg, 4, 3, 'h7777, 1003);

    // A full occasion
    env.fill_wait(0, image, request);
    fw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    decodes += occ.predicted_decodes();
    early += ue_early(occ);
    detections += occ.predicted_detections();
    if (detections != 2 || early == 0) $fatal(1, "counters: the occasion gives %0d detections and %0d early", detections, early);
    expect_counters("after one occasion", decodes, early, skipped, detections, 0, 0);

    // A GO waiting for buffer 1 is cancelled by a reuse GO of buffer 0
    fw.go(cfg, 1, image, image.llr.size(), 1'b0, waiting);
    fw.go(cfg, 0, image, image.llr.size(), 1'b1, occ);
    waiting.cancel();
    fw.wait_closed(occasion_timeout);
    decodes += occ.predicted_decodes();
    early += ue_early(occ);
    detections += occ.predicted_detections();
    skipped += ue_jobs(cfg);
    expect_counters("after a cancelled GO", decodes, early, skipped, detections, 0, 0);

    // Cleared by any write, then counting from zero
    for (int k = 0; k < 6; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, rng.next32());
    expect_counters("after the clearing writes", 0, 0, 0, 0, 0, 0);
    other = new(cfg.n_cce * cfg.cce_llrs);
    other.noise(rng, 10);
    other.place_cand(cfg, 1, 2, RntiUe, 1004);
    env.fill_wait(1, other, request);
    fw.go(cfg, 1, other, other.llr.size(), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_counters("after an occasion from zero", occ.predicted_decodes(), ue_early(occ), 0,
                    occ.predicted_detections(), 0, 0);
    for (int k = 0; k < 6; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, 0);
  endtask

  task automatic counters_scan();
    bng_scan_cfg cfg = new();
    bng_image image;
    bng_scan_expect occ;
    bng_scan_expect waiting;
    bng_fill request;
    int unsigned order[$];
    int decodes = 0;
    int early = 0;
    int skipped = 0;
    int detections = 0;
    sfw.identify(1'b1);
    sfw.setup_ring(RingBase, 64, 32);

    cfg.n_cce = 100;
    cfg.sizes = '{40, 60, 100, 140};
    cfg.al_mask = 'b11110;
    cfg.size_mask = 'b0011;
    cfg.order(order);
    image = new(cfg.n_cce * cfg.cce_llrs);
    image.noise(rng, 25);
    for (int k = 0; k < 5; k++)
      void'(image.place(bng_scan_cfg::pos_cce(order[7 * k]) * cfg.cce_llrs, cfg.a(order[7 * k]),
                        cfg.e(order[7 * k]), 'h6000 + k, 1010 + k, 0.0, JobNoiseless));

    // An occasion past the 96-decode limit
    env.fill_wait(0, image, request);
    sfw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
    sfw.wait_closed(occasion_timeout);
    decodes += occ.predicted_decodes();
    early += occ.predicted_early();
    skipped += occ.predicted_skipped();
    detections += occ.predicted_detections();
    if (skipped == 0 || detections == 0) $fatal(1, "counters: the scan occasion skips %0d and detects %0d", skipped, detections);
    expect_counters("after a scan occasion", decodes, early, skipped, detections, 0, 0);

    // A cancelled GO skips every position from SCAN_START
    cfg.start = order[100];
    sfw.go(cfg, 1, image, image.llr.size(), 1'b0, waiting);
    sfw.go(cfg, 0, image, image.llr.size(), 1'b1, occ);
    waiting.cancel();
    sfw.wait_closed(occasion_timeout);
    decodes += occ.predicted_decodes();
    early += occ.predicted_early();
    skipped += occ.predicted_skipped() + waiting.predicted_skipped();
    detections += occ.predicted_detections();
    expect_counters("after a cancelled scan GO", decodes, early, skipped, detections, 0, 0);

    for (int k = 0; k < 6; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, rng.next32());
    expect_counters("after the clearing writes", 0, 0, 0, 0, 0, 0);
  endtask

  // Beats without the marker outside a fill, and fills cut by a new first beat
  task automatic counters_stream();
    bng_image image = new(8 * 37);
    bng_image whole = new(8 * 20);
    bng_fill request;
    image.noise(rng, 31);
    whole.noise(rng, 31);

    request = env.fill(1, image, FILL_NO_MARKER);
    env.wait_fill(request, 20000, "unmarked beats");
    env.cycles(10);
    expect_counters("after unmarked beats", 0, 0, 0, 0, 37, 0);

    request = env.fill(0, image, FILL_CUT, 11);
    request = env.fill(0, image, FILL_CUT, 5);
    env.fill_wait(0, whole, request);
    env.cycles(10);
    expect_counters("after two cut fills", 0, 0, 0, 0, 37, 2);
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
  endtask

  // ==========================================================================
  // Timed accesses and events
  // ==========================================================================

  // Cycles are numbered by the APB interface and read after a falling edge.
  // An access phase, a stream beat or a write response numbered c completes
  // at the rising edge that ends cycle c. An outcome is recorded against the
  // offset of the event from the access phase, event minus access.

  longint unsigned responses[$];

  task automatic watch_responses();
    forever begin
      @(negedge env.avif.clk_i);
      #(SettlePs + 1);
      if (env.avif.rst_ni && env.avif.bvalid === 1'b1 && env.avif.bready === 1'b1)
        responses.push_back(env.pvif.cycle);
    end
  endtask

  // One APB transfer whose access phase is cycle `access`. A caller that
  // returns from one transfer may start the next at once, with its setup
  // phase in the cycle after the access phase before.
  task automatic timed_access(bit write, int unsigned addr, int unsigned wdata, longint unsigned access,
                              output int unsigned rdata, output bit error, input bit at_once = 1'b0);
    virtual bng_apb_if pvif = env.pvif;
    apb.lock.get();
    if (!at_once) @(negedge pvif.clk_i);
    if (pvif.cycle >= access)
      bng_log::error($sformatf("APB access wanted in cycle %0d, which has passed (cycle %0d)", access, pvif.cycle));
    while (pvif.cycle + 1 < access) @(negedge pvif.clk_i);
    pvif.psel = 1'b1;
    pvif.penable = 1'b0;
    pvif.pwrite = write;
    pvif.paddr = 12'(addr);
    pvif.pwdata = write ? wdata : rng.next32();
    pvif.pstrb = write ? 4'hF : 4'h0;
    @(negedge pvif.clk_i);
    pvif.penable = 1'b1;
    #(SettlePs);
    if (pvif.pready !== 1'b1) bng_log::error($sformatf("APB access to %03h without PREADY", addr));
    rdata = pvif.prdata;
    error = pvif.pslverr;
    @(negedge pvif.clk_i);
    apb.idle();
    apb.lock.put();
  endtask

  task automatic timed_write(int unsigned addr, int unsigned data, longint unsigned access,
                             bit expect_error = 1'b0);
    int unsigned unused;
    bit error;
    timed_access(1'b1, addr, data, access, unused, error);
    if (error !== expect_error)
      bng_log::error($sformatf("APB write %03h <= %08h in cycle %0d: PSLVERR %0d, expected %0d", addr, data,
                               access, error, expect_error));
  endtask

  // One beat offered from cycle `offer` until TREADY. TUSER carries the
  // marker and the buffer, and TKEEP is full unless given.
  task automatic timed_beat(longint unsigned offer, bit marker, bit buffer, bit last,
                            output longint unsigned taken, input bit [7:0] keep = 8'hFF);
    virtual bng_stream_if svif = env.svif;
    if (!env.source.idle()) $fatal(1, "timed beat while the stream source is busy");
    @(negedge svif.clk_i);
    while (env.pvif.cycle < offer) @(negedge svif.clk_i);
    svif.tvalid = 1'b1;
    svif.tuser = {buffer, marker};
    svif.tlast = last;
    svif.tdata = {rng.next32(), rng.next32()};
    svif.tkeep = keep;
    forever begin
      #(SettlePs);
      if (svif.tready === 1'b1) break;
      @(negedge svif.clk_i);
    end
    taken = env.pvif.cycle;
    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  // Beats back to back, the first with the marker, none with TLAST
  task automatic stream_block(int beats, bit buffer);
    virtual bng_stream_if svif = env.svif;
    longint unsigned limit = env.pvif.cycle + longint'(4 * beats + 1000);
    if (!env.source.idle()) $fatal(1, "stream block while the stream source is busy");
    for (int b = 0; b < beats; b++) begin
      @(negedge svif.clk_i);
      svif.tvalid = 1'b1;
      svif.tuser = {buffer, b == 0};
      svif.tlast = 1'b0;
      svif.tdata = {rng.next32(), rng.next32()};
      svif.tkeep = 8'hFF;
      forever begin
        #(SettlePs);
        if (svif.tready === 1'b1) break;
        if (env.pvif.cycle > limit) $fatal(1, "stream block into buffer %0d stalled at beat %0d", buffer, b);
        @(negedge svif.clk_i);
      end
    end
    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  // ==========================================================================
  // Outcome of an access against an event
  // ==========================================================================

  // A trial that lands on an offset already seen must repeat its outcome
  function void record_outcome(string what, ref bit outcomes[int], input int offset, bit value);
    if (outcomes.exists(offset) && outcomes[offset] != value)
      bng_log::error($sformatf("%s: two events %0d cycles from the access phase give different outcomes",
                               what, offset));
    outcomes[offset] = value;
  endfunction

  // visible: a read saw the event. kept: the event survived a clearing
  // write. A read returns the value at the end of its setup phase, so it
  // sees updates up to the cycle before the setup phase, and a write keeps
  // an update of its own cycle. Whatever the delay from the port to the
  // update, exactly one offset, the update in the setup cycle, is then seen
  // by neither. A write that wins over the update of its own cycle leaves
  // two such offsets.
  function void judge(string what, bit visible[int], bit kept[int], string unit = "cycles from the access phase");
    int lost[$];

    foreach (visible[offset]) begin
      if (!kept.exists(offset)) continue;
      if (visible[offset] && kept[offset])
        bng_log::error($sformatf("%s: an event %0d cycles from the access phase is both seen by a read and kept by a clearing write",
                                 what, offset));
      if (!visible[offset] && !kept[offset]) lost.push_back(offset);
    end
    foreach (visible[offset])
      foreach (visible[other])
        if (other < offset && visible[offset] && !visible[other])
          bng_log::error($sformatf("%s: a read sees the event at %0d cycles but not at %0d", what, offset, other));
    foreach (kept[offset])
      foreach (kept[other])
        if (other > offset && kept[offset] && !kept[other])
          bng_log::error($sformatf("%s: a clearing write keeps the event at %0d cycles but not at %0d", what,
                                   offset, other));
    foreach (visible[offset])
      foreach (kept[other])
        if ((visible[offset] && other < offset && kept[other]) || (kept[offset] && visible[other] && other > offset))
          bng_log::error($sformatf("%s: events at %0d and %0d cycles are seen out of order", what, offset, other));

    if (lost.size() != 1) begin
      bng_log::error($sformatf("%s: %0d event offsets (%p) are seen neither by a read nor by a clearing write, expected one, the update in the setup cycle",
                               what, lost.size(), lost));
      return;
    end
    if (!visible.exists(lost[0] - 1) || !visible[lost[0] - 1] || !kept.exists(lost[0] + 1) || !kept[lost[0] + 1])
      bng_log::error($sformatf("%s: the sweep did not cover the cycles around offset %0d", what, lost[0]));
    else
      bng_log::note($sformatf("%s: an event at %0d (%s) updates in the setup cycle, earlier ones are read, later ones kept",
                              what, lost[0], unit));
  endfunction

  // ==========================================================================
  // Counter clear in the cycle of an increment
  // ==========================================================================

  // One dropped beat, and then one first beat that discards an unfinished
  // fill, is placed at a range of cycles around an APB access to its
  // counter
  task automatic t_counter_clear();
    bit visible[int];
    bit kept[int];
    longint unsigned taken;

    clear_sweep(BNG_REG_CNT_DROPPED, 1'b0, visible, kept);
    judge("CNT_DROPPED", visible, kept);
    apb.write(BNG_REG_CNT_DROPPED, 0);

    // A first beat without TLAST leaves a fill open for the next one to discard
    visible.delete();
    kept.delete();
    timed_beat(env.pvif.cycle + 2, 1'b1, 1'b0, 1'b0, taken);
    clear_sweep(BNG_REG_CNT_ABANDONED, 1'b1, visible, kept);
    judge("CNT_ABANDONED", visible, kept);

    // A one-beat fill closes the last one, and the buffer is let go
    apb.write(BNG_REG_CNT_ABANDONED, 0);
    timed_beat(env.pvif.cycle + 2, 1'b1, 1'b0, 1'b1, taken);
    env.cycles(10);
    apb.expect_read(BNG_REG_CNT_ABANDONED, 1);
    apb.expect_read(BNG_REG_FILL_LEN0, 8);
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
    apb.write(BNG_REG_CNT_ABANDONED, 0);
    apb.write(BNG_REG_CNT_DROPPED, 0);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_FILL_DONE0);

    t_counter_replay();
  endtask

  // Each trial clears the counter, then places one access phase and one beat
  // offset cycles from it, and reads the count that is left
  task automatic clear_sweep(int unsigned counter, bit first_beat, ref bit visible[int], ref bit kept[int]);
    string what = counter == BNG_REG_CNT_DROPPED ? "CNT_DROPPED" : "CNT_ABANDONED";
    for (int offset = -8; offset <= 4; offset++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned access;
        longint unsigned taken;
        int unsigned rdata;
        int unsigned value;
        bit error;
        apb.write(counter, 0);
        env.cycles(10);
        access = env.pvif.cycle + 12;
        fork
          timed_access(pass == 1, counter, rng.next32(), access, rdata, error);
          timed_beat(access + longint'(offset), first_beat, 1'b0, 1'b0, taken);
        join
        env.cycles(10);
        apb.read(counter, value);
        if (error || value > 1 || pass == 0 && rdata > 1)
          bng_log::error($sformatf("%s: one beat gives PSLVERR %0d, read %0d, count %0d", what, error, rdata,
                                   value));
        if (pass == 1) record_outcome(what, kept, int'(taken - access), value == 1);
        else record_outcome(what, visible, int'(taken - access), rdata == 1);
      end
    end
  endtask

  // ==========================================================================
  // Interrupt status clear in the cycle of an event
  // ==========================================================================

  // Each W1C bit is cleared by a write of 1 in a range of cycles around its
  // event, and read in the same range: a dropped beat, a beat past the
  // store, and the write response, with an error, of an end record
  task automatic t_irq_clear();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    irq_dropped();
    irq_overflow();
    irq_responses();
  endtask

  // The bit after a trial, with irq_o following the enabled bits
  task automatic irq_after(int unsigned bit_mask, string what, output bit value);
    int unsigned status;
    int unsigned enabled;
    env.cycles(10);
    apb.read(BNG_REG_IRQ_STATUS, status);
    apb.read(BNG_REG_IRQ_ENABLE, enabled);
    value = (status & bit_mask) != 0;
    if (env.pvif.irq !== ((status & enabled) != 0))
      bng_log::error($sformatf("IRQ_STATUS %02h under IRQ_ENABLE %02h, irq_o is %b after the %s trial", status,
                               enabled, env.pvif.irq, what));
  endtask

  task automatic irq_dropped();
    bit visible[int];
    bit kept[int];
    apb.write(BNG_REG_IRQ_ENABLE, BNG_IRQ_DROPPED);
    for (int offset = -8; offset <= 4; offset++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned access;
        longint unsigned taken;
        int unsigned rdata;
        bit error;
        bit value;
        apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_DROPPED);
        env.cycles(10);
        access = env.pvif.cycle + 12;
        fork
          timed_access(pass == 1, BNG_REG_IRQ_STATUS, BNG_IRQ_DROPPED, access, rdata, error);
          timed_beat(access + longint'(offset), 1'b0, 1'b0, 1'b0, taken);
        join
        irq_after(BNG_IRQ_DROPPED, "DROPPED", value);
        if (pass == 1) record_outcome("IRQ_STATUS.DROPPED", kept, int'(taken - access), value);
        else record_outcome("IRQ_STATUS.DROPPED", visible, int'(taken - access), (rdata & BNG_IRQ_DROPPED) != 0);
      end
    end
    judge("IRQ_STATUS.DROPPED", visible, kept);
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_DROPPED);
    apb.write(BNG_REG_IRQ_ENABLE, 0);
    apb.write(BNG_REG_CNT_DROPPED, 0);
  endtask

  // A fill of exactly the store, then one more beat with TLAST
  task automatic irq_overflow();
    bit visible[int];
    bit kept[int];
    int trial = 0;
    apb.write(BNG_REG_IRQ_ENABLE, BNG_IRQ_OVERFLOW);
    for (int offset = -7; offset <= 3; offset++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned access;
        longint unsigned taken;
        int unsigned rdata;
        int buffer = trial % 2;
        bit error;
        bit value;
        stream_block(STORE_LLRS / 8, 1'(buffer));
        access = env.pvif.cycle + 12;
        fork
          timed_access(pass == 1, BNG_REG_IRQ_STATUS, BNG_IRQ_OVERFLOW, access, rdata, error);
          timed_beat(access + longint'(offset), 1'b0, 1'(buffer), 1'b1, taken);
        join
        irq_after(BNG_IRQ_OVERFLOW, "OVERFLOW", value);
        if (pass == 1) record_outcome("IRQ_STATUS.OVERFLOW", kept, int'(taken - access), value);
        else record_outcome("IRQ_STATUS.OVERFLOW", visible, int'(taken - access), (rdata & BNG_IRQ_OVERFLOW) != 0);

        apb.expect_read(buffer == 0 ? BNG_REG_FILL_LEN0 : BNG_REG_FILL_LEN1, STORE_LLRS);
        apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OVERFLOW);
        apb.write(BNG_REG_CTRL, buffer == 0 ? BNG_CTRL_DISCARD0 : BNG_CTRL_DISCARD1);
        trial++;
      end
    end
    judge("IRQ_STATUS.OVERFLOW", visible, kept);
    apb.write(BNG_REG_IRQ_ENABLE, 0);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_FILL_DONE0 | BNG_STATUS_FILL_DONE1);
  endtask

  // A GO with REUSE and no candidate (ue) or no CCE (scan) writes only its
  // end record. Ready channels and an immediate response make the time
  // from the GO to the response the same in every trial.
  task automatic irq_responses();
    bit visible_done[int];
    bit kept_done[int];
    bit visible_error[int];
    bit kept_error[int];
    int latency;
    longint unsigned go_access;
    longint unsigned response;
    quiet_memory();
    setup_ring_build(64, 0, BNG_IRQ_OCC_DONE | BNG_IRQ_ERROR);
    fork
      watch_responses();
    join_none

    env.memory.inject[env.memory.committed] = 2'b10;
    go_end_only(0, go_access);
    wait_response(1, "calibration", response);
    latency = int'(response - go_access);
    env.cycles(10);
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OCC_DONE | BNG_IRQ_ERROR);
    drain_build();
    bng_log::note($sformatf("irq_clear: the end record's write response comes %0d cycles after the GO access phase",
                            latency));

    for (int offset = -8; offset <= 4; offset++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned access;
        int unsigned rdata;
        int prior = responses.size();
        bit error;
        bit done;
        bit failed;
        int seen;
        env.memory.inject[env.memory.committed] = 2'b10;
        go_end_only(0, go_access);
        access = go_access + longint'(latency) - longint'(offset);
        if (access < go_access + 3) access = go_access + 3;
        timed_access(pass == 1, BNG_REG_IRQ_STATUS, BNG_IRQ_OCC_DONE | BNG_IRQ_ERROR, access, rdata, error);
        wait_response(prior + 1, "trial", response);
        seen = int'(response - access);
        irq_after(BNG_IRQ_OCC_DONE, "OCC_DONE", done);
        irq_after(BNG_IRQ_ERROR, "ERROR", failed);
        if (pass == 1) begin
          record_outcome("IRQ_STATUS.OCC_DONE", kept_done, seen, done);
          record_outcome("IRQ_STATUS.ERROR", kept_error, seen, failed);
        end else begin
          record_outcome("IRQ_STATUS.OCC_DONE", visible_done, seen, (rdata & BNG_IRQ_OCC_DONE) != 0);
          record_outcome("IRQ_STATUS.ERROR", visible_error, seen, (rdata & BNG_IRQ_ERROR) != 0);
        end
        apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OCC_DONE | BNG_IRQ_ERROR);
        drain_build();
      end
    end
    judge("IRQ_STATUS.OCC_DONE", visible_done, kept_done);
    judge("IRQ_STATUS.ERROR", visible_error, kept_error);
    apb.write(BNG_REG_IRQ_ENABLE, 0);
  endtask

  // ==========================================================================
  // Occasions that write only an end record
  // ==========================================================================

  // Every channel ready and the response at once
  function void quiet_memory();
    env.memory.aw_ready_percent = 100;
    env.memory.w_ready_percent = 100;
    env.memory.b_delay_max = 0;
  endfunction

  task automatic setup_ring_build(int unsigned size, int unsigned level, int unsigned irq_enable);
    if (scan_build) begin
      sfw.identify(1'b1);
      sfw.setup_ring(RingBase, size, level, irq_enable);
    end else begin
      fw.identify();
      fw.setup_ring(RingBase, size, level, irq_enable);
    end
  endtask

  task automatic drain_build();
    if (scan_build) sfw.drain();
    else fw.drain(0);
  endtask

  // The live registers hold their reset values: no candidate, no CCE
  task automatic go_end_only(int buffer, output longint unsigned access);
    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_scan_expect occ = new(sfw.occasion + 1, buffer, cfg, null, 0, BNG_END_REUSED);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
    end else begin
      bng_occ_cfg cfg = new();
      bng_expect occ = new(fw.occasion + 1, buffer, cfg, null, 0, BNG_END_REUSED);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
    end
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_GO, (buffer & BNG_GO_BUFFER_MASK) | BNG_GO_REUSE, access);
  endtask

  // Cycle of write response number count, counted from the start of the watch
  task automatic wait_response(int count, string what, output longint unsigned cycle);
    longint unsigned limit = env.pvif.cycle + 5000;
    while (responses.size() < count) begin
      if (env.pvif.cycle > limit) $fatal(1, "%s: write response %0d not seen", what, count);
      @(negedge env.pvif.clk_i);
    end
    cycle = responses[count-1];
  endtask

  // ==========================================================================
  // Read pointer against a write response
  // ==========================================================================

  // A four-slot ring is full and one end record waits. RING_RD moved by one
  // lets that record be written, and a second access is placed around its
  // write response: a read of RING_WR, a write that moves RING_RD on by two
  // more, a write of RING_RD to the slot after the new record, which is
  // legal only once RING_WR has moved at the end of the setup phase, a
  // write of 1 to every IRQ_STATUS bit while the WATERMARK level rises, and
  // a read of the level itself. The watermark is the ring size, so the
  // level falls with the first RING_RD write and rises with the response.
  localparam int RaceSlots = 4;

  int unsigned race_rd;
  int unsigned race_checked;

  typedef enum int {
    RACE_READ,
    RACE_MOVE,
    RACE_CATCH,
    RACE_CLEAR,
    RACE_LEVEL
  } race_e;

  task automatic t_ring_race();
    bit visible[int];
    bit accepted[int];
    bit level[int];
    int latency = -1;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(RaceSlots, RaceSlots, BNG_IRQ_WATERMARK);
    race_rd = 0;
    race_checked = 0;
    fork
      watch_responses();
      watch_irq();
    join_none

    for (int op = RACE_READ; op <= RACE_LEVEL; op++) begin
      for (int offset = -8; offset <= 4; offset++) begin
        int seen;
        race_trial(race_e'(op), offset, latency, seen, visible, accepted, level);
      end
    end
    judge_catch(visible, accepted);
    judge_level(visible, level);
    level_writes();
    ring_move();
  endtask

  // Cycles in which irq_o rose and fell
  longint unsigned irq_rises[$];
  longint unsigned irq_falls[$];

  task automatic watch_irq();
    logic last = 1'b0;
    forever begin
      @(negedge env.pvif.clk_i);
      #(SettlePs + 1);
      if (env.pvif.rst_ni && env.pvif.irq !== last) begin
        if (env.pvif.irq === 1'b1) irq_rises.push_back(env.pvif.cycle);
        else irq_falls.push_back(env.pvif.cycle);
      end
      last = env.pvif.irq;
    end
  endtask

  // The interrupt of the WATERMARK level changes in the third cycle after an
  // access phase or a write response, one cycle after the level
  function void expect_irq_edge(string what, bit rise, longint unsigned event_cycle);
    longint unsigned expected = event_cycle + 3;
    if (rise) begin
      foreach (irq_rises[k]) if (irq_rises[k] == expected) return;
    end else begin
      foreach (irq_falls[k]) if (irq_falls[k] == expected) return;
    end
    bng_log::error($sformatf("%s: irq_o does not %s in cycle %0d, three cycles after cycle %0d", what,
                             rise ? "rise" : "fall", expected, event_cycle));
  endfunction

  function int unsigned ring_next(int unsigned pointer, int steps = 1);
    for (int k = 0; k < steps; k++) pointer = scan_build ? sfw.next(pointer) : fw.next(pointer);
    return pointer;
  endfunction

  function int unread(int unsigned wr, int unsigned rd);
    int count = int'(wr & BNG_RING_IDX_MASK) - int'(rd & BNG_RING_IDX_MASK);
    if ((wr & BNG_RING_WRAP) != (rd & BNG_RING_WRAP)) count += RaceSlots;
    return count;
  endfunction

  // Records up to RING_WR go to the scoreboard in order
  task automatic race_check_records(int unsigned wr);
    while ((race_checked & BNG_RING_PTR_MASK) != (wr & BNG_RING_PTR_MASK)) begin
      int unsigned addr = RingBase + BNG_RECORD_BYTES * (race_checked & BNG_RING_IDX_MASK);
      record_t record = env.memory.read_record(addr);
      if (scan_build) sfw.check_record(record);
      else fw.check_record(record, addr);
      race_checked = ring_next(race_checked);
    end
  endtask

  // RING_WR, RING_RD, RING_FULL and WATERMARK agree with each other
  task automatic race_state(string what, output int unsigned wr, output int unsigned rd);
    int unsigned status;
    int unsigned pending;
    int count;
    apb.read(BNG_REG_RING_WR, wr);
    apb.read(BNG_REG_RING_RD, rd);
    apb.read(BNG_REG_STATUS, status);
    apb.read(BNG_REG_IRQ_STATUS, pending);
    count = unread(wr, rd);
    if (count < 0 || count > RaceSlots || ((status & BNG_STATUS_RING_FULL) != 0) != (count == RaceSlots) ||
        ((pending & BNG_IRQ_WATERMARK) != 0) != (count >= RaceSlots))
      bng_log::error($sformatf("%s: RING_WR %05h, RING_RD %05h, STATUS %08h, IRQ_STATUS %08h disagree", what, wr,
                               rd, status, pending));
  endtask

  // Fills the ring with end records, then leaves one more waiting
  task automatic race_fill();
    int unsigned wr;
    int unsigned rd;
    longint unsigned go_access;
    race_state("before the fill", wr, rd);
    while (unread(wr, rd) < RaceSlots) begin
      int prior = responses.size();
      longint unsigned unused;
      go_end_only(0, go_access);
      wait_response(prior + 1, "ring fill", unused);
      env.cycles(4);
      race_state("during the fill", wr, rd);
    end
    race_check_records(wr);
    go_end_only(0, go_access);
    env.cycles(60);
    race_state("with a record waiting", wr, rd);
    if (unread(wr, rd) != RaceSlots) bng_log::error("ring_race: the waiting record was written into a full ring");
  endtask

  task automatic race_trial(race_e op, int offset, ref int latency, output int seen, ref bit visible[int],
                            ref bit accepted[int], ref bit level[int]);
    string names[5] = '{"read of RING_WR", "RING_RD write", "RING_RD write to the new RING_WR",
                        "IRQ_STATUS write", "read of IRQ_STATUS"};
    int unsigned wr;
    int unsigned rd;
    int unsigned rdata;
    int unsigned data;
    int unsigned addr;
    longint unsigned first;
    longint unsigned access;
    longint unsigned response;
    int prior;
    bit error;
    string what;

    race_fill();
    race_state("at the trial", wr, rd);
    what = $sformatf("ring_race: %s", names[op]);
    prior = responses.size();

    // Free one slot, and place the second access
    first = env.pvif.cycle + 2;
    timed_write(BNG_REG_RING_RD, ring_next(rd), first);
    if (latency < 0) begin
      wait_response(prior + 1, "ring calibration", response);
      latency = int'(response - first);
      bng_log::note($sformatf("ring_race: the waiting record's write response comes %0d cycles after the RING_RD access phase",
                              latency));
      env.cycles(20);
      race_check_records(ring_next(wr));
      race_fill();
      race_state("at the trial", wr, rd);
      prior = responses.size();
      first = env.pvif.cycle + 2;
      timed_write(BNG_REG_RING_RD, ring_next(rd), first);
    end
    access = first + longint'(latency) - longint'(offset);
    if (access < first + 3) access = first + 3;

    case (op)
      RACE_READ: begin
        addr = BNG_REG_RING_WR;
        data = 0;
      end
      RACE_MOVE: begin
        addr = BNG_REG_RING_RD;
        data = ring_next(rd, 3);
      end
      RACE_CATCH: begin
        addr = BNG_REG_RING_RD;
        data = ring_next(wr);
      end
      RACE_LEVEL: begin
        addr = BNG_REG_IRQ_STATUS;
        data = 0;
      end
      default: begin
        addr = BNG_REG_IRQ_STATUS;
        data = BNG_IRQ_ALL;
      end
    endcase
    timed_access(op != RACE_READ && op != RACE_LEVEL, addr, data, access, rdata, error);
    wait_response(prior + 1, what, response);
    seen = int'(response - access);
    env.cycles(20);

    // Both take effect, and the unread count uses the new values
    begin
      int unsigned wr_after;
      int unsigned rd_after;
      int unsigned wr_new = ring_next(wr);
      race_state(what, wr_after, rd_after);
      if (wr_after != wr_new)
        bng_log::error($sformatf("%s at %0d cycles: RING_WR %05h, expected %05h", what, seen, wr_after, wr_new));
      case (op)
        RACE_READ: begin
          if (error || rdata != wr && rdata != wr_new)
            bng_log::error($sformatf("%s at %0d cycles: %05h, PSLVERR %0d", what, seen, rdata, error));
          record_outcome(what, visible, seen, rdata == wr_new);
          if (rd_after != ring_next(rd)) bng_log::error($sformatf("%s: RING_RD %05h", what, rd_after));
        end
        RACE_MOVE: begin
          if (error || rd_after != data)
            bng_log::error($sformatf("%s at %0d cycles: RING_RD %05h, expected %05h, PSLVERR %0d", what, seen,
                                     rd_after, data, error));
        end
        RACE_CATCH: begin
          record_outcome(what, accepted, seen, !error);
          if (rd_after != (error ? ring_next(rd) : data))
            bng_log::error($sformatf("%s at %0d cycles: RING_RD %05h after PSLVERR %0d", what, seen, rd_after,
                                     error));
        end
        RACE_LEVEL: begin
          if (error) bng_log::error($sformatf("%s: PSLVERR", what));
          record_outcome(what, level, seen, (rdata & BNG_IRQ_WATERMARK) != 0);
          if (rd_after != ring_next(rd)) bng_log::error($sformatf("%s: RING_RD %05h", what, rd_after));
          expect_irq_edge($sformatf("%s, RING_RD write", what), 1'b0, first);
          expect_irq_edge($sformatf("%s, write response", what), 1'b1, response);
        end
        default: begin
          if (error) bng_log::error($sformatf("%s: PSLVERR", what));
          if (rd_after != ring_next(rd)) bng_log::error($sformatf("%s: RING_RD %05h", what, rd_after));
        end
      endcase
      race_check_records(wr_after);
    end
  endtask

  // The WATERMARK level is registered after the unread count, so a read
  // sees a write response one cycle later than it sees RING_WR move
  function void judge_level(bit visible[int], bit level[int]);
    int both = 0;
    bit rose = 1'b0;
    bit low = 1'b0;
    foreach (level[offset]) begin
      if (!visible.exists(offset + 1)) continue;
      both++;
      rose |= level[offset];
      low |= !level[offset];
      if (level[offset] != visible[offset + 1])
        bng_log::error($sformatf("ring_race: a write response %0d cycles from the access phase is %s the WATERMARK level, but one a cycle later is %s a read of RING_WR",
                                 offset, level[offset] ? "seen in" : "not seen in",
                                 visible[offset + 1] ? "seen by" : "not seen by"));
    end
    if (both < 3 || !rose || !low)
      bng_log::error($sformatf("ring_race: %0d level offsets against RING_WR, level high %0d, low %0d: the sweep missed the response",
                               both, rose, low));
    else
      bng_log::note($sformatf("ring_race: the WATERMARK level follows RING_WR by one cycle at %0d response offsets",
                              both));
  endfunction

  // RING_WATERMARK and RING_RD writes against IRQ_STATUS reads in the
  // transfer directly after them and in the one after that, with irq_o
  // following the level. The ring is full after the sweep.
  task automatic level_writes();
    int unsigned wr;
    int unsigned rd;
    race_state("before the level writes", wr, rd);
    if (unread(wr, rd) != RaceSlots) begin
      bng_log::error($sformatf("ring_race: %0d unread records after the sweep, expected %0d", unread(wr, rd),
                               RaceSlots));
      return;
    end
    level_pair("RING_WATERMARK above the unread count", BNG_REG_RING_WATERMARK, RaceSlots + 1, 1'b1);
    level_pair("RING_WATERMARK at the unread count", BNG_REG_RING_WATERMARK, RaceSlots, 1'b0);
    level_pair("RING_WATERMARK of 0", BNG_REG_RING_WATERMARK, 0, 1'b1);
    level_pair("RING_WATERMARK of 1", BNG_REG_RING_WATERMARK, 1, 1'b0);
    level_pair("RING_RD to RING_WR", BNG_REG_RING_RD, wr, 1'b1);
    race_check_records(wr);
  endtask

  // One write that flips the level, then two reads at the smallest spacing
  task automatic level_pair(string what, int unsigned addr, int unsigned data, bit old_level);
    longint unsigned access = env.pvif.cycle + 2;
    int unsigned unused;
    int unsigned first;
    int unsigned second;
    bit write_error;
    bit first_error;
    bit second_error;
    timed_access(1'b1, addr, data, access, unused, write_error);
    timed_access(1'b0, BNG_REG_IRQ_STATUS, 0, access + 2, first, first_error, 1'b1);
    timed_access(1'b0, BNG_REG_IRQ_STATUS, 0, access + 4, second, second_error, 1'b1);
    env.cycles(2);
    if (write_error || first_error || second_error)
      bng_log::error($sformatf("level after %s: PSLVERR %0d on the write, %0d and %0d on the reads", what,
                               write_error, first_error, second_error));
    if (((first & BNG_IRQ_WATERMARK) != 0) != old_level)
      bng_log::error($sformatf("level after %s: IRQ_STATUS reads %08h in the directly following transfer, expected WATERMARK %0d from before the write",
                               what, first, old_level));
    if (((second & BNG_IRQ_WATERMARK) != 0) != !old_level)
      bng_log::error($sformatf("level after %s: IRQ_STATUS reads %08h in the transfer after, expected WATERMARK %0d",
                               what, second, !old_level));
    expect_irq_edge(what, !old_level, access);
  endtask

  // The RING_RD check uses RING_WR as a read in the same access phase
  // would return it
  function void judge_catch(bit visible[int], bit accepted[int]);
    int both = 0;
    bit moved = 1'b0;
    bit stayed = 1'b0;
    foreach (accepted[offset]) begin
      if (!visible.exists(offset)) continue;
      both++;
      moved |= visible[offset];
      stayed |= !visible[offset];
      if (accepted[offset] != visible[offset])
        bng_log::error($sformatf("ring_race: a write response %0d cycles from the access phase is %s a read of RING_WR but %s the RING_RD check",
                                 offset, visible[offset] ? "seen by" : "not seen by",
                                 accepted[offset] ? "passes" : "fails"));
    end
    if (both < 3 || !moved || !stayed)
      bng_log::error($sformatf("ring_race: %0d offsets of both kinds, RING_WR moved %0d, stayed %0d: the sweep missed the response",
                               both, moved, stayed));
    else
      bng_log::note($sformatf("ring_race: %0d response offsets seen by a read and by the RING_RD check alike", both));
  endfunction

  // ==========================================================================
  // Counter clear in the cycle of a result or an end record
  // ==========================================================================

  // The DMA takes a core result or an end record at a cycle no port shows,
  // so each trial replays the same occasion from an idle block and places
  // the access t cycles after the GO that starts it. With ready channels
  // and an immediate response the occasion runs the same cycles every time,
  // which the trials check on the last write response, and the sweep over
  // t then meets the update in the cycle of the access. Outcomes are
  // recorded against -t, the offset of the GO from the access.
  typedef enum int {
    REPLAY_DETECT,
    REPLAY_EARLY,
    REPLAY_CANCEL
  } replay_e;

  bng_occ_cfg  replay_cfg;
  bng_scan_cfg replay_scan_cfg;
  bng_image    replay_images[2];
  int          replay_fill[2];
  int          replay_delay;

  task automatic t_counter_replay();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    fork
      watch_responses();
    join_none
    replay_setup();

    replay_sweep(REPLAY_DETECT, BNG_REG_CNT_DECODES, "CNT_DECODES");
    replay_sweep(REPLAY_DETECT, BNG_REG_CNT_DETECTIONS, "CNT_DETECTIONS");
    replay_sweep(REPLAY_EARLY, BNG_REG_CNT_EARLY, "CNT_EARLY");
    replay_sweep(REPLAY_CANCEL, BNG_REG_CNT_SKIPPED, "CNT_SKIPPED");
    for (int k = 0; k < 6; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, 0);
  endtask

  // One candidate (ue) or one position (scan) at AL 4: buffer 0 holds a
  // codeword for it, buffer 1 noise on which the model ends the decode early
  task automatic replay_setup();
    bng_fill request;
    bit found = 1'b0;
    if (scan_build) begin
      replay_scan_cfg = new();
      replay_scan_cfg.n_cce = 4;
      replay_scan_cfg.sizes = '{40, 60, 100, 140};
      replay_scan_cfg.al_mask = 'b00100;
      replay_scan_cfg.size_mask = 'b0001;
      replay_scan_cfg.write_to(apb);
    end else begin
      replay_cfg = new();
      replay_cfg.n_cce = 4;
      replay_cfg.sizes = '{40, 60, 100, 140};
      replay_cfg.set_rnti(0, RntiUe);
      replay_cfg.set_cand(0, 0, 2, 'b0001);
      replay_cfg.write_to(apb);
    end

    for (int attempt = 0; attempt < 50 && !found; attempt++) begin
      int detections;
      int early;
      foreach (replay_images[b]) begin
        replay_images[b] = new(4 * CCE_LLRS_RESET);
        replay_images[b].noise(rng, b == 0 ? 8 : 31);
        replay_fill[b] = replay_images[b].llr.size();
      end
      if (!replay_images[0].place(0, 40, 4 * CCE_LLRS_RESET, RntiUe, 1200 + attempt, 0.0, JobNoiseless))
        continue;
      replay_predict(0, detections, early);
      if (detections != 1 || early != 0) continue;
      replay_predict(1, detections, early);
      found = detections == 0 && early == 1;
    end
    if (!found) $fatal(1, "counter_clear: no pair of images gives one detection and one early decode");

    // Both fills are searched once, so that a GO without REUSE waits
    foreach (replay_images[b]) begin
      longint unsigned unused;
      int records;
      int skipped;
      int prior = responses.size();
      env.fill_wait(b, replay_images[b], request);
      replay_go(b, 1'b0, unused, records, skipped);
      wait_response(prior + records, "counter replay set-up", unused);
      env.cycles(10);
      drain_build();
    end
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_VALID0 | BNG_STATUS_VALID1 | BNG_STATUS_BUSY | BNG_STATUS_PENDING);
  endtask

  task automatic replay_predict(int buffer, output int detections, output int early);
    if (scan_build) begin
      bng_scan_expect probe = new(0, buffer, replay_scan_cfg, replay_images[buffer], replay_fill[buffer], 0);
      probe.predict();
      detections = probe.predicted_detections();
      early = probe.predicted_early();
    end else begin
      bng_expect probe = new(0, buffer, replay_cfg, replay_images[buffer], replay_fill[buffer], 0);
      probe.predict();
      detections = probe.predicted_detections();
      early = ue_early(probe);
    end
  endtask

  // A GO as firmware writes it, with its predicted records queued
  task automatic replay_go(int buffer, bit reuse, output longint unsigned access, output int records,
                           output int skipped);
    if (scan_build) begin
      bng_scan_expect occ = new(sfw.occasion + 1, buffer, replay_scan_cfg, replay_images[buffer],
                                replay_fill[buffer], reuse ? BNG_END_REUSED : 0);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
      records = occ.predicted_detections() + 1;
      skipped = occ.positions.size();
    end else begin
      bng_expect occ = new(fw.occasion + 1, buffer, replay_cfg, replay_images[buffer], replay_fill[buffer],
                           reuse ? BNG_END_REUSED : 0);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
      records = occ.predicted_detections() + 1;
      skipped = ue_jobs(replay_cfg);
    end
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_GO, (buffer & BNG_GO_BUFFER_MASK) | (reuse ? BNG_GO_REUSE : 0), access);
  endtask

  // The newest GO waits for a fill and is cancelled
  function void replay_cancel_last();
    if (scan_build) sfw.expected[$].cancel();
    else fw.expected[$].cancel();
  endfunction

  // DETECT and EARLY run one occasion. CANCEL runs the detecting occasion
  // with two GOs for buffer 1 behind it. The second cancels the first, whose
  // end record waits for the running occasion's, and a CTRL.ABORT cancels
  // the second after the count has been read.
  task automatic replay_trial(replay_e kind, int unsigned counter, bit write, int t, output bit outcome);
    longint unsigned go_access;
    longint unsigned unused;
    longint unsigned last;
    int unsigned rdata;
    int unsigned value;
    int records;
    int increment = 1;
    int skipped;
    int prior;
    bit error;

    apb.write(counter, 0);
    env.cycles(10);
    prior = responses.size();
    replay_go(kind == REPLAY_EARLY ? 1 : 0, 1'b1, go_access, records, skipped);
    if (kind == REPLAY_CANCEL) begin
      int waiting;
      replay_go(1, 1'b0, unused, waiting, skipped);
      replay_go(1, 1'b0, unused, waiting, skipped);
      if (scan_build) begin
        sfw.expected[sfw.expected.size()-2].cancel();
        increment = sfw.expected[sfw.expected.size()-2].predicted_skipped();
      end else begin
        fw.expected[fw.expected.size()-2].cancel();
        increment = ue_jobs(replay_cfg);
      end
      records++;
    end
    if (go_access + longint'(t) < env.pvif.cycle + 2 || t < 3)
      bng_log::error($sformatf("counter_clear: an access %0d cycles after the GO cannot be placed", t));
    timed_access(write, counter, rng.next32(), go_access + longint'(t), rdata, error);
    wait_response(prior + records, "counter replay", last);
    if (replay_delay < 0) replay_delay = int'(last - go_access);
    else if (int'(last - go_access) != replay_delay)
      bng_log::error($sformatf("counter_clear: the replayed occasion's last write response comes %0d cycles after its GO, before %0d",
                               int'(last - go_access), replay_delay));
    env.cycles(10);
    apb.read(counter, value);
    if (error || value != 0 && value != increment || !write && rdata != 0 && rdata != increment)
      bng_log::error($sformatf("counter_clear: counter %03h with one update of %0d reads %0d after the trial, %0d in it, PSLVERR %0d",
                               counter, increment, value, rdata, error));
    outcome = write ? value == increment : rdata == increment;

    if (kind == REPLAY_CANCEL) begin
      prior = responses.size();
      apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
      replay_cancel_last();
      wait_response(prior + 1, "counter replay abort", unused);
      env.cycles(10);
    end
    drain_build();
  endtask

  // The first t that a read sees is found by bisection, and the sweep runs
  // on both sides of it
  task automatic replay_sweep(replay_e kind, int unsigned counter, string what);
    bit visible[int];
    bit kept[int];
    bit outcome;
    int low = kind == REPLAY_CANCEL ? 12 : 3;
    int high;
    string name = what;

    replay_delay = -1;
    replay_trial(kind, counter, 1'b0, low, outcome);
    if (outcome) begin
      bng_log::error($sformatf("%s: the update comes too soon after the GO for the sweep", what));
      return;
    end
    record_outcome(name, visible, -low, outcome);
    high = replay_delay + 2;
    replay_trial(kind, counter, 1'b0, high, outcome);
    record_outcome(name, visible, -high, outcome);
    if (!outcome) begin
      bng_log::error($sformatf("%s: a read after the last write response does not see the update", what));
      return;
    end
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      replay_trial(kind, counter, 1'b0, middle, outcome);
      record_outcome(name, visible, -middle, outcome);
      if (outcome) high = middle;
      else low = middle;
    end

    for (int t = high - 4; t <= high + 3; t++) begin
      if (t < (kind == REPLAY_CANCEL ? 12 : 3)) continue;
      for (int pass = 0; pass < 2; pass++) begin
        replay_trial(kind, counter, pass == 1, t, outcome);
        if (pass == 1) record_outcome(name, kept, -t, outcome);
        else record_outcome(name, visible, -t, outcome);
      end
    end
    bng_log::note($sformatf("%s: a read %0d cycles after the GO is the first to see the update", what, high));
    judge(name, visible, kept, "minus the cycles from the GO to the access");
  endtask

  // ==========================================================================
  // CTRL requests against events of the occasion flow
  // ==========================================================================

  // A CTRL or GO write acts in the cycle after its access phase. The test
  // places DISCARD1 around the TLAST of a fill, HALT around the start of a
  // burst and ABORT around the start of a pending occasion, each at every
  // cycle from the port event, and sweeps ABORT over the last job hand-off
  // of a replayed occasion, which no port shows.
  task automatic t_ctrl_race();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    fork
      watch_responses();
      watch_bursts();
    join_none

    discard_tlast();
    abort_start();
    handoff_setup();
    halt_burst();
    abort_handoff();
  endtask

  longint unsigned burst_starts[$];

  // First cycle of each AWVALID
  task automatic watch_bursts();
    bit previous = 1'b0;
    forever begin
      @(negedge env.avif.clk_i);
      #(SettlePs + 1);
      if (env.avif.rst_ni && env.avif.awvalid === 1'b1 && !previous) burst_starts.push_back(env.pvif.cycle);
      previous = env.avif.rst_ni && env.avif.awvalid === 1'b1;
    end
  endtask

  // The discard acts in the cycle after its access phase. A TLAST accepted
  // in that cycle or later finds the buffer filling, so the buffer stays
  // valid. An earlier TLAST has made it valid and the discard clears it.
  task automatic discard_tlast();
    for (int offset = -6; offset <= 4; offset++) begin
      longint unsigned access;
      longint unsigned taken;
      int unsigned status;
      bit valid;
      bit expected;
      stream_block(4, 1'b1);
      access = env.pvif.cycle + 12;
      fork
        timed_write(BNG_REG_CTRL, BNG_CTRL_DISCARD1, access);
        timed_beat(access + longint'(offset), 1'b0, 1'b1, 1'b1, taken);
      join
      env.cycles(10);
      apb.read(BNG_REG_STATUS, status);
      valid = (status & BNG_STATUS_VALID1) != 0;
      expected = int'(taken - access) >= 1;
      if (valid != expected || (status & (BNG_STATUS_FILLING1 | BNG_STATUS_FILL_DONE1)) != BNG_STATUS_FILL_DONE1)
        bng_log::error($sformatf("ctrl_race: TLAST %0d cycles after a DISCARD1 access phase leaves STATUS %08h, VALID1 expected %0d",
                                 int'(taken - access), status, expected));
      apb.expect_read(BNG_REG_FILL_LEN1, 40);
      if (valid) apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
      apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_VALID1 | BNG_STATUS_FILLING1);
    end
    bng_log::note("ctrl_race: DISCARD1 against TLAST at offsets -6 to 4 done");
  endtask

  // HALT takes effect at the edge that completes its write. A record taken
  // in the access cycle still raises AWVALID two cycles later, and no burst
  // rises after that.
  // The replayed occasion of the hand-off sweep writes its first record at
  // the same cycle after the GO every time.
  task automatic halt_burst();
    int natural;
    int held = 0;
    int started = 0;
    int starts = burst_starts.size();

    handoff_jobs(1);
    handoff_go(1'b1);
    handoff_wait("HALT calibration");
    if (burst_starts.size() == starts) $fatal(1, "ctrl_race: the replayed occasion writes no record");
    natural = int'(burst_starts[starts] - handoff_go_access);

    for (int t = natural - 6; t <= natural + 2; t++) begin
      longint unsigned access;
      longint unsigned cleared;
      bit expect_start;
      bit seen_start = 1'b0;
      bit late_start = 1'b0;
      int unsigned status;
      bit error;
      bit halted_early;
      starts = burst_starts.size();
      handoff_go(1'b1);
      access = handoff_go_access + longint'(t);
      timed_write(BNG_REG_CTRL, BNG_CTRL_HALT, access);

      // HALTED read at once by firmware that will reset the block next
      timed_access(1'b0, BNG_REG_STATUS, 0, access + 2, status, error, 1'b1);
      halted_early = (status & BNG_STATUS_HALTED) != 0;
      env.cycles(natural + 40 - t);
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_HALTED | BNG_STATUS_AXI_IDLE,
                      BNG_STATUS_HALTED | BNG_STATUS_AXI_IDLE);
      cleared = env.pvif.cycle + 2;
      timed_write(BNG_REG_CTRL, 0, cleared);
      for (int k = starts; k < burst_starts.size(); k++) begin
        if (burst_starts[k] <= access + 2) begin
          seen_start = 1'b1;
        end else if (burst_starts[k] <= cleared) begin
          late_start = 1'b1;
          bng_log::note($sformatf("ctrl_race: AWVALID rose %0d cycles after the HALT access phase", int'(burst_starts[k] - access)));
          if (halted_early)
            bng_log::error($sformatf("ctrl_race: STATUS read in the transfer after HALT gives HALTED, and AWVALID then rises %0d cycles after the HALT access phase",
                                     int'(burst_starts[k] - access)));
        end
      end
      expect_start = handoff_go_access + longint'(natural) <= access + 2;
      if (seen_start && burst_starts[starts] != handoff_go_access + longint'(natural))
        bng_log::error($sformatf("ctrl_race: the replayed occasion's first burst starts %0d cycles after its GO, before %0d",
                                 int'(burst_starts[starts] - handoff_go_access), natural));
      if (seen_start != expect_start || late_start)
        bng_log::error($sformatf("ctrl_race: HALT %0d cycles after the GO, first burst due %0d cycles after it: burst started by the second cycle after the access phase %0d, later while halted %0d",
                                 t, natural, seen_start, late_start));
      if (seen_start) started++;
      else held++;
      handoff_wait("halted occasion");
    end
    if (started == 0 || held == 0)
      bng_log::error($sformatf("ctrl_race: %0d bursts started and %0d held, the HALT sweep missed the burst", started,
                               held));
    bng_log::note($sformatf("ctrl_race: HALT against a burst due %0d cycles after the GO: %0d started, %0d held",
                            natural, started, held));
  endtask

  // ==========================================================================
  // ABORT against a pending start
  // ==========================================================================

  // A GO for buffer 1 waits for the fill in progress, and the TLAST that
  // lets it start is placed around an access phase. A STATUS read there
  // finds where PENDING falls, which places the start. An ABORT there must
  // cancel the GO when it acts in or before the cycle of the start and
  // find it started after that.
  task automatic abort_start();
    bit cleared[int];
    bit cancelled[int];
    int last_cleared = -100;
    int first_cancelled = 100;

    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = -8; offset <= 4; offset++) begin
        longint unsigned access;
        longint unsigned taken;
        longint unsigned unused;
        int unsigned rdata;
        int unsigned status;
        int prior = responses.size();
        bit error;
        bit valid;
        stream_block(4, 1'b1);
        go_end_only_wait(1);
        access = env.pvif.cycle + 12;
        fork
          if (pass == 0) timed_access(1'b0, BNG_REG_STATUS, 0, access, rdata, error);
          else timed_access(1'b1, BNG_REG_CTRL, BNG_CTRL_ABORT, access, rdata, error);
          timed_beat(access + longint'(offset), 1'b0, 1'b1, 1'b1, taken);
        join
        wait_response(prior + 1, "abort against a start", unused);
        env.cycles(10);
        apb.read(BNG_REG_STATUS, status);
        valid = (status & BNG_STATUS_VALID1) != 0;
        if (pass == 0) begin
          record_outcome("ctrl_race: STATUS.PENDING", cleared, int'(taken - access),
                         (rdata & BNG_STATUS_PENDING) == 0);
          if (valid) bng_log::error("ctrl_race: an occasion started on buffer 1 and left it valid");
        end else begin
          bit was_cancelled = last_end_cancelled();
          record_outcome("ctrl_race: ABORT against a start", cancelled, int'(taken - access), was_cancelled);
          if (was_cancelled != valid)
            bng_log::error($sformatf("ctrl_race: ABORT with TLAST %0d cycles after it: CANCELLED %0d but VALID1 %0d",
                                     int'(taken - access), was_cancelled, valid));
        end
        drain_build();
        if (valid) apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
      end
    end

    foreach (cleared[offset]) if (cleared[offset] && offset > last_cleared) last_cleared = offset;
    foreach (cancelled[offset]) if (cancelled[offset] && offset < first_cancelled) first_cancelled = offset;
    foreach (cancelled[offset])
      if (cancelled[offset] != (offset >= last_cleared + 3))
        bng_log::error($sformatf("ctrl_race: ABORT with TLAST %0d cycles after it %s the GO, a read sees the start from TLAST %0d cycles after it",
                                 offset, cancelled[offset] ? "cancels" : "does not cancel", last_cleared));
    if (!cleared.exists(last_cleared + 1) || !cancelled.exists(last_cleared + 2) || !cancelled.exists(last_cleared + 3))
      bng_log::error($sformatf("ctrl_race: the ABORT sweep did not cover the start (last read offset %0d)", last_cleared));
    bng_log::note($sformatf("ctrl_race: a read sees the start up to TLAST %0d cycles after its access phase, ABORT cancels from %0d",
                            last_cleared, first_cancelled));
  endtask

  // A GO for a buffer without a fill, which waits
  task automatic go_end_only_wait(int buffer);
    longint unsigned access;
    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_scan_expect occ = new(sfw.occasion + 1, buffer, cfg, null, 0, 0);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
    end else begin
      bng_occ_cfg cfg = new();
      bng_expect occ = new(fw.occasion + 1, buffer, cfg, null, 0, 0);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
    end
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_GO, buffer & BNG_GO_BUFFER_MASK, access);
  endtask

  // The end record of the newest GO, read from the ring before the
  // scoreboard takes it. A CANCELLED one turns the prediction into a cancel.
  function bit last_end_cancelled();
    int unsigned index = (scan_build ? sfw.ring_rd : fw.ring_rd) & BNG_RING_IDX_MASK;
    record_t record = env.memory.read_record(RingBase + BNG_RECORD_BYTES * index);
    bit flag = ((record[BNG_END_W_COUNTS] & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT & BNG_END_CANCELLED) != 0;
    if (flag) begin
      if (scan_build) sfw.expected[$].cancel();
      else fw.expected[$].cancel();
    end
    return flag;
  endfunction

  // ==========================================================================
  // ABORT against the last job hand-off
  // ==========================================================================

  // Three jobs at AL 4 are handed to rate recovery one after the other. An
  // ABORT t cycles after the GO leaves ABORTED exactly when a job is left
  // unissued, which each end record shows against its skipped jobs and
  // decode count, and every trial's records must fit one split of the jobs
  // between the cores. The hand-off shows at no port and the occasion does
  // not repeat its cycles exactly, so each trial is judged alone. A
  // bisection finds where ABORTED stops, and the window around it must
  // give both outcomes.
  task automatic abort_handoff();
    bit aborted[int];
    int low = 3;
    int high;
    bit outcome;
    int aborted_count = 0;
    int complete_count = 0;

    handoff_jobs(3);
    handoff_trial(low, outcome);
    aborted[low] = outcome;
    high = low + 4000;
    handoff_trial(high, outcome);
    aborted[high] = outcome;
    if (!aborted[low] || aborted[high]) begin
      bng_log::error($sformatf("ctrl_race: ABORT %0d and %0d cycles after the GO give ABORTED %0d and %0d", low, high,
                               aborted[low], aborted[high]));
      return;
    end
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      handoff_trial(middle, outcome);
      aborted[middle] = outcome;
      if (outcome) low = middle;
      else high = middle;
    end
    for (int t = low - 3; t <= high + 3; t++) begin
      if (t < 3) continue;
      handoff_trial(t, outcome);
      if (outcome) aborted_count++;
      else complete_count++;
    end
    if (aborted_count == 0 || complete_count == 0)
      bng_log::error($sformatf("ctrl_race: ABORT from %0d to %0d cycles after the GO gives %0d aborted and %0d complete occasions, the window missed the last hand-off",
                               low - 3, high + 3, aborted_count, complete_count));
    bng_log::note($sformatf("ctrl_race: ABORT from %0d to %0d cycles after the GO: %0d aborted, %0d complete",
                            low - 3, high + 3, aborted_count, complete_count));
  endtask

  bng_occ_cfg      handoff_cfg;
  bng_scan_cfg     handoff_scan_cfg;
  bng_image        handoff_image;
  longint unsigned handoff_go_access;

  task automatic handoff_setup();
    bng_fill request;
    handoff_image = new(12 * CCE_LLRS_RESET);
    handoff_image.noise(rng, 20);
    if (scan_build) begin
      handoff_scan_cfg = new();
      handoff_scan_cfg.n_cce = 12;
      handoff_scan_cfg.sizes = '{40, 60, 100, 140};
      handoff_scan_cfg.al_mask = 'b00100;
      handoff_scan_cfg.size_mask = 'b0001;
      handoff_scan_cfg.write_to(apb);
    end else begin
      handoff_cfg = new();
      handoff_cfg.n_cce = 12;
      handoff_cfg.sizes = '{40, 60, 100, 140};
      handoff_cfg.set_rnti(0, RntiUe);
      for (int i = 0; i < 3; i++) handoff_cfg.set_cand(i, 4 * i, 2, 'b0001);
      handoff_cfg.write_to(apb);
    end
    env.fill_wait(0, handoff_image, request);
    handoff_go(1'b0);
    handoff_wait("hand-off set-up");
  endtask

  // One job for the HALT sweep, three for the hand-off sweep. With one job
  // the occasion takes the same cycles every time, while three jobs leave
  // the two cores in a state that alternates between occasions.
  task automatic handoff_jobs(int count);
    if (scan_build) begin
      handoff_scan_cfg.n_cce = 4 * count;
      handoff_scan_cfg.write_to(apb);
    end else begin
      for (int i = 0; i < 3; i++) handoff_cfg.set_cand(i, 4 * i, 2, i < count ? 'b0001 : 'b0000);
      handoff_cfg.write_to(apb);
    end
  endtask

  // Every open occasion closed, its records taken by the scoreboard
  task automatic handoff_wait(string what);
    longint unsigned limit = env.pvif.cycle + 20000;
    while ((scan_build ? sfw.expected.size() : fw.expected.size()) > 0) begin
      if (env.pvif.cycle > limit) $fatal(1, "ctrl_race: %s did not close", what);
      env.cycles(50);
      drain_build();
    end
  endtask

  task automatic handoff_go(bit reuse);
    longint unsigned access;
    handoff_expect(reuse);
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_GO, reuse ? BNG_GO_REUSE : 0, access);
    handoff_go_access = access;
  endtask

  // The expectation of a GO for buffer 0 with the hand-off configuration
  function void handoff_expect(bit reuse);
    if (scan_build) begin
      bng_scan_expect occ = new(sfw.occasion + 1, 0, handoff_scan_cfg, handoff_image,
                                handoff_image.llr.size(), reuse ? BNG_END_REUSED : 0);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
    end else begin
      bng_expect occ = new(fw.occasion + 1, 0, handoff_cfg, handoff_image, handoff_image.llr.size(),
                           reuse ? BNG_END_REUSED : 0);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
    end
  endfunction

  // The end record is scored as an abandoned occasion, whose skipped jobs
  // must come with ABORTED
  task automatic handoff_trial(int t, output bit aborted);
    int unsigned counts;
    handoff_go(1'b1);
    if (scan_build) sfw.expected[$].exact = 1'b0;
    else fw.expected[$].exact = 1'b0;
    timed_write(BNG_REG_CTRL, BNG_CTRL_ABORT, handoff_go_access + longint'(t));
    handoff_wait("aborted occasion");
    counts = scan_build ? sfw.closed[$].end_seen[BNG_END_W_COUNTS] : fw.closed[$].end_seen[BNG_END_W_COUNTS];
    aborted = ((counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT & BNG_END_ABORTED) != 0;
  endtask

  // ==========================================================================
  // Ring move against a result reaching the DMA
  // ==========================================================================

  // A replayed one-decode occasion writes a detection and an end record,
  // and RING_BASE (or RING_SIZE) is written at each cycle from before its
  // first burst to after its last response. The write is judged in its
  // access cycle, which no port shows against the result's arrival, so each
  // trial is judged alone: an accepted write finds no burst in flight, every
  // burst after it goes to the new ring from slot 0 and every burst before
  // it to the old one. A refused write changes nothing. The new ring of a
  // RING_SIZE write has two slots, so RING_WR wraps there if both records
  // follow the write.
  localparam int unsigned MovedBase    = RingBase + 32'h0001_0000;
  localparam int unsigned MovedSlots   = 64;
  localparam int unsigned ResizedSlots = 2;

  longint unsigned aw_cycles[$];
  int unsigned     aw_addrs[$];
  record_t         aw_records[$];

  // Each record is copied when the memory stores its burst, because a
  // resized ring can write slot 0 again within one trial
  task automatic watch_addresses();
    int stored = env.memory.committed;
    forever begin
      @(negedge env.avif.clk_i);
      #(SettlePs + 1);
      if (env.avif.rst_ni && env.avif.awvalid === 1'b1 && env.avif.awready === 1'b1) begin
        aw_cycles.push_back(env.pvif.cycle);
        aw_addrs.push_back(env.avif.awaddr);
      end
      while (env.memory.committed > stored && aw_records.size() < aw_addrs.size()) begin
        aw_records.push_back(env.memory.read_record(aw_addrs[aw_records.size()]));
        stored++;
      end
    end
  endtask

  // Ring pointer after count records from an empty ring of size slots
  function int unsigned pointer_after(int count, int unsigned slots);
    int unsigned pointer = 0;
    for (int k = 0; k < count; k++) begin
      pointer++;
      if ((pointer & BNG_RING_IDX_MASK) >= slots) pointer = (pointer & BNG_RING_WRAP) ^ BNG_RING_WRAP;
    end
    return pointer;
  endfunction

  task automatic ring_move(bit resize = 1'b0);
    string name = resize ? "RING_SIZE" : "RING_BASE";
    string what = resize ? "ring_resize" : "ring_race";
    int unsigned addr = resize ? BNG_REG_RING_SIZE : BNG_REG_RING_BASE;
    int unsigned value = resize ? ResizedSlots : MovedBase;
    int unsigned new_base = resize ? RingBase : MovedBase;
    int unsigned new_slots = resize ? ResizedSlots : MovedSlots;
    longint unsigned go_access;
    int first_burst;
    int last_response;
    int accepted = 0;
    int refused = 0;
    int split = 0;
    int records;
    int skipped;
    int bursts = aw_cycles.size();
    int prior;
    longint unsigned last;

    fork
      watch_addresses();
    join_none
    setup_ring_build(MovedSlots, 0, 0);
    env.memory.check_ring = 1'b0;
    replay_setup();

    prior = responses.size();
    bursts = aw_cycles.size();
    replay_go(0, 1'b1, go_access, records, skipped);
    wait_response(prior + records, "ring move calibration", last);
    first_burst = int'(aw_cycles[bursts] - go_access);
    last_response = int'(last - go_access);
    env.cycles(10);
    drain_build();

    for (int t = first_burst - 8; t <= last_response + 3; t++) begin
      int unsigned wr;
      int unsigned unused;
      longint unsigned access;
      bit error;
      int moved = 0;
      prior = responses.size();
      bursts = aw_cycles.size();
      replay_go(0, 1'b1, go_access, records, skipped);
      access = go_access + longint'(t);
      timed_access(1'b1, addr, value, access, unused, error);
      wait_response(prior + records, "ring move", last);
      env.cycles(10);

      // Bursts against the write, and the records in port order
      for (int k = bursts; k < aw_cycles.size(); k++) begin
        bit after = !error && aw_cycles[k] > access;
        int unsigned base = after ? new_base : RingBase;
        int unsigned slot = after ? moved : (aw_addrs[k] - RingBase) / BNG_RECORD_BYTES;
        if (!error && aw_cycles[k] <= access && responses[prior + k - bursts] >= access)
          bng_log::error($sformatf("%s: %s accepted %0d cycles after the GO with a burst in flight", what, name, t));
        if (aw_addrs[k] != base + BNG_RECORD_BYTES * slot || slot >= (after ? new_slots : MovedSlots))
          bng_log::error($sformatf("%s: %s %s %0d cycles after the GO, then a burst at %08h", what, name,
                                   error ? "refused" : "accepted", t, aw_addrs[k]));
        if (after) moved++;
        if (k >= aw_records.size()) begin
          bng_log::error($sformatf("%s: the burst at %08h was never stored", what, aw_addrs[k]));
          continue;
        end
        if (scan_build) sfw.check_record(aw_records[k]);
        else fw.check_record(aw_records[k], aw_addrs[k]);
      end
      apb.read(BNG_REG_RING_WR, wr);
      if (!error && wr != pointer_after(moved, new_slots))
        bng_log::error($sformatf("%s: %s accepted %0d cycles after the GO, %0d records moved, RING_WR %05h", what,
                                 name, t, moved, wr));
      if (resize) begin
        int unsigned status;
        apb.expect_read(BNG_REG_RING_SIZE, error ? MovedSlots : ResizedSlots);
        apb.read(BNG_REG_STATUS, status);
        if (((status & BNG_STATUS_RING_FULL) != 0) != (!error && moved == ResizedSlots))
          bng_log::error($sformatf("%s: RING_SIZE %s %0d cycles after the GO, %0d records moved, STATUS %08h", what,
                                   error ? "refused" : "accepted", t, moved, status));
      end else begin
        apb.expect_read(BNG_REG_RING_BASE, error ? RingBase : MovedBase);
      end
      if (error) refused++;
      else accepted++;
      if (!error && moved > 0 && moved < records) split++;

      // Back to an empty ring at the first base and size
      timed_write(addr, resize ? MovedSlots : RingBase, env.pvif.cycle + 2);
      apb.expect_read(BNG_REG_RING_WR, 0);
      apb.expect_read(BNG_REG_RING_RD, 0);
      if (scan_build) sfw.ring_rd = 0;
      else fw.ring_rd = 0;
    end
    if (accepted == 0 || refused == 0)
      bng_log::error($sformatf("%s: %s %0d times accepted and %0d times refused, the sweep missed the records",
                               what, name, accepted, refused));
    bng_log::note($sformatf("%s: %s from %0d to %0d cycles after the GO, %0d accepted (%0d between the two records), %0d refused",
                            what, name, first_burst - 8, last_response + 3, accepted, split, refused));
    env.memory.check_ring = 1'b1;
  endtask

  // RING_SIZE against the records of a replayed occasion
  task automatic t_ring_resize();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(MovedSlots, 0, 0);
    fork
      watch_responses();
    join_none
    ring_move(1'b1);
  endtask

  // ==========================================================================
  // HALT under back-pressure
  // ==========================================================================

  // Records wait behind a held AXI channel when HALT is written. Every
  // burst the DMA has started by the access cycle must then be written
  // whole, at most four, and no other burst may start while HALT is set.
  // Results are still taken into the queue of four records and counted, so
  // CNT_DETECTIONS may run ahead of the detection records in the ring by at
  // most four, and by exactly the queue's fill once every channel has been
  // ready for a while. Trials of the second round then clear HALT: the
  // queued records and the rest of the occasion must be written in order
  // and match the model, and CNT_DETECTIONS must equal the detection
  // records in the ring. HALT is set again before the block is reset
  // alone, which loses whatever is queued. A fill and an APB read start in
  // the first cycle after the reset, ahead of a new occasion. Each pattern
  // holds the channels in its own way.
  typedef enum int {
    PRESSURE_AW,
    PRESSURE_W,
    PRESSURE_BOTH,
    PRESSURE_MID_BURST
  } pressure_e;

  localparam int PressureRounds     = 2;
  localparam int PressureDetections = 16;
  localparam int PressureAfterReset = 6;
  localparam int PressureTimeout    = 20000;
  localparam int HaltedRecordsMax   = 4;

  longint unsigned axi_aw[$];
  longint unsigned axi_wlast[$];
  int              pressure_written;

  bng_occ_cfg      pressure_cfg;
  bng_scan_cfg     pressure_scan_cfg;

  task automatic t_halt_pressure();
    string patterns[4] = '{"AWREADY low", "WREADY low", "AWREADY and WREADY low", "stall in mid-burst"};
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    fork
      watch_axi();
    join_none

    for (int round = 0; round < PressureRounds; round++)
      for (int pattern = 0; pattern < 4; pattern++) begin
        bng_log::note($sformatf("halt_pressure: trial %0d, %s", 4 * round + pattern, patterns[pattern]));
        halt_trial(pressure_e'(pattern), 4 * round + pattern);
      end
    if (pressure_written == 0)
      bng_log::error("halt_pressure: no record was written after a HALT access phase, so the case was missed");
  endtask

  // Handshakes in the cycle they complete
  task automatic watch_axi();
    forever begin
      @(negedge env.avif.clk_i);
      #(SettlePs + 1);
      if (env.avif.rst_ni && env.avif.awvalid === 1'b1 && env.avif.awready === 1'b1)
        axi_aw.push_back(env.pvif.cycle);
      if (env.avif.rst_ni && env.avif.wvalid === 1'b1 && env.avif.wready === 1'b1 && env.avif.wlast === 1'b1)
        axi_wlast.push_back(env.pvif.cycle);
    end
  endtask

  function int count_after(longint unsigned cycles[$], longint unsigned after);
    int count = 0;
    foreach (cycles[k]) count += cycles[k] > after;
    return count;
  endfunction

  // Codewords at count AL 2 candidates (ue) or positions (scan) side by
  // side, each a detection of the model
  function bng_image pressure_image(int count, int seed);
    bng_image image = new(2 * (count + 1) * CCE_LLRS_RESET);
    image.noise(rng, 20);
    if (scan_build) begin
      pressure_scan_cfg = new();
      pressure_scan_cfg.n_cce = 2 * count;
      pressure_scan_cfg.sizes = '{40, 60, 100, 140};
      pressure_scan_cfg.al_mask = 'b00010;
      pressure_scan_cfg.size_mask = 'b0001;
      for (int i = 0; i < count; i++)
        if (!image.place(2 * i * CCE_LLRS_RESET, 40, 2 * CCE_LLRS_RESET, rng.range(0, 'hFFFF), seed + i, 0.0,
                         JobNoiseless))
          $fatal(1, "halt_pressure: model refused a codeword");
    end else begin
      pressure_cfg = new();
      pressure_cfg.n_cce = 2 * count + 2;
      pressure_cfg.sizes = '{40, 60, 100, 140};
      pressure_cfg.set_rnti(0, RntiUe);
      for (int i = 0; i < count; i++) begin
        pressure_cfg.set_cand(i, 2 * i, 1, 'b0001);
        image.place_cand(pressure_cfg, i, 0, RntiUe, seed + i);
      end
    end
    return image;
  endfunction

  // GO as firmware writes it. Returns the decodes the model predicts.
  task automatic pressure_go(int buffer, bng_image image, int detections, output int decodes);
    int predicted;
    if (scan_build) begin
      bng_scan_expect occ;
      sfw.go(pressure_scan_cfg, buffer, image, image.llr.size(), 1'b0, occ);
      predicted = occ.predicted_detections();
      decodes = occ.predicted_decodes();
    end else begin
      bng_expect occ;
      fw.go(pressure_cfg, buffer, image, image.llr.size(), 1'b0, occ);
      predicted = occ.predicted_detections();
      decodes = occ.predicted_decodes();
    end
    if (predicted != detections)
      $fatal(1, "halt_pressure: the model predicts %0d detections, the test was built for %0d", predicted,
             detections);
  endtask

  function int detections_read();
    return scan_build ? sfw.detections : fw.detections;
  endfunction

  function int closed_read();
    return scan_build ? sfw.closed.size() : fw.closed.size();
  endfunction

  task automatic wait_halted(string what);
    int unsigned status;
    longint unsigned limit = env.pvif.cycle + longint'(PressureTimeout);
    do fw.status(status); while ((status & BNG_STATUS_HALTED) == 0 && env.pvif.cycle < limit);
    if ((status & BNG_STATUS_HALTED) == 0) $fatal(1, "halt_pressure: STATUS %08h, never HALTED %s", status, what);
  endtask

  task automatic stop_service_build();
    if (scan_build) sfw.stop_service();
    else fw.stop_service();
  endtask

  // AWVALID (aw set) or WVALID high
  task automatic wait_valid(bit aw, int timeout);
    longint unsigned limit = env.pvif.cycle + longint'(timeout);
    forever begin
      @(negedge env.pvif.clk_i);
      #(SettlePs + 1);
      if ((aw ? env.avif.awvalid : env.avif.wvalid) === 1'b1) return;
      if (env.pvif.cycle > limit)
        $fatal(1, "halt_pressure: no %s after %0d cycles", aw ? "AWVALID" : "WVALID", timeout);
    end
  endtask

  task automatic halt_trial(pressure_e pattern, int trial);
    bng_axi_memory memory = env.memory;
    bng_image image;
    bng_image after;
    bng_fill request;
    longint unsigned access;
    longint unsigned limit;
    int buffer = trial % 2;
    int unsigned wr;
    int unsigned value;
    int unsigned decodes_halt;
    int unsigned decodes;
    int unsigned detections;
    int decodes_predicted;
    int responses_start;
    int aw_after;
    int wlast_after;
    int aw_halted;
    int closed_before;
    int ring_detections;
    int queued;
    bit clear = trial >= 4;

    // Block idle, counters and scoreboard counts cleared
    memory.aw_hold = 1'b0;
    memory.w_hold = 1'b0;
    memory.w_stall_beat = 0;
    memory.aw_ready_percent = rng.range(40, 100);
    memory.w_ready_percent = rng.range(40, 100);
    memory.b_delay_max = rng.range(0, 12);
    setup_ring_build(64, 0, 0);
    for (int k = 0; k < 6; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, 0);
    fw.detections = 0;
    sfw.detections = 0;
    responses_start = memory.responses;

    image = pressure_image(PressureDetections, 3000 + 100 * trial);
    env.fill_wait(buffer, image, request);

    // Channels held from the GO on, or a burst stalled after a few records
    case (pattern)
      PRESSURE_AW:   memory.aw_hold = 1'b1;
      PRESSURE_W:    memory.w_hold = 1'b1;
      PRESSURE_BOTH: begin
        memory.aw_hold = 1'b1;
        memory.w_hold = 1'b1;
      end
      default: ;
    endcase
    pressure_go(buffer, image, PressureDetections, decodes_predicted);
    closed_before = scan_build ? sfw.closed.size() : fw.closed.size();

    // A GO that waits for a fill of buffer 0 and a cancelled one, which
    // the reset must forget before the fill from its first cycle
    if (scan_build) begin
      bng_scan_expect occ;
      repeat (2) sfw.go_only(pressure_scan_cfg, 0, image, image.llr.size(), 1'b0, occ);
      sfw.expected[sfw.expected.size()-2].cancel();
    end else begin
      bng_expect occ;
      repeat (2) fw.go_only(pressure_cfg, 0, image, image.llr.size(), 1'b0, occ);
      fw.expected[fw.expected.size()-2].cancel();
    end

    case (pattern)
      PRESSURE_AW, PRESSURE_BOTH: wait_valid(1'b1, PressureTimeout);
      PRESSURE_W: wait_valid(1'b0, PressureTimeout);
      default: begin
        int passed = axi_wlast.size() + rng.range(0, 3);
        limit = env.pvif.cycle + longint'(PressureTimeout);
        while (axi_wlast.size() < passed && env.pvif.cycle < limit) env.cycles(1);
        memory.w_stall_beat = rng.range(1, 3);
        while (!memory.w_hold && env.pvif.cycle < limit) env.cycles(1);
        if (!memory.w_hold) $fatal(1, "halt_pressure: no burst reached its stall beat");
      end
    endcase
    env.cycles(rng.range(0, 500));

    // HALT while records wait, then the channels let go
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_CTRL, BNG_CTRL_HALT, access);
    env.cycles(20);
    apb.read(BNG_REG_CNT_DECODES, decodes_halt);
    env.cycles(rng.range(0, 800));
    memory.aw_hold = 1'b0;
    memory.w_hold = 1'b0;
    memory.w_stall_beat = 0;

    wait_halted("after the HALT write");

    // Bursts started after the access phase, each whole
    aw_after = count_after(axi_aw, access);
    wlast_after = count_after(axi_wlast, access);
    pressure_written += aw_after;
    bng_log::note($sformatf("halt_pressure: %0d bursts started and %0d finished after the HALT access phase, %0d decodes counted",
                            aw_after, wlast_after, decodes_halt));
    if (aw_after > HaltedRecordsMax || wlast_after > HaltedRecordsMax)
      bng_log::error($sformatf("halt_pressure: %0d bursts started and %0d finished after the HALT access phase, at most %0d may",
                               aw_after, wlast_after, HaltedRecordsMax));
    if ((pattern == PRESSURE_AW || pattern == PRESSURE_BOTH) ? aw_after == 0 : wlast_after == 0)
      bng_log::error("halt_pressure: the burst held at the HALT access phase never finished");
    if (env.avif.awvalid !== 1'b0 || env.avif.wvalid !== 1'b0 || memory.bursts != memory.committed ||
        memory.responses != memory.committed || memory.w_data.size() != 0)
      bng_log::error($sformatf("halt_pressure: HALTED with AWVALID %0d, WVALID %0d, %0d bursts, %0d with data, %0d responses, %0d beats left",
                               env.avif.awvalid, env.avif.wvalid, memory.bursts, memory.committed,
                               memory.responses, memory.w_data.size()));

    // Every record written is in the ring, checked against the model
    apb.read(BNG_REG_RING_WR, wr);
    if ((wr & BNG_RING_PTR_MASK) != memory.responses - responses_start)
      bng_log::error($sformatf("halt_pressure: RING_WR %05h after %0d write responses", wr,
                               memory.responses - responses_start));
    drain_build();
    ring_detections = detections_read();
    if (ring_detections >= PressureDetections || closed_read() != closed_before)
      $fatal(1, "halt_pressure: %0d of %0d detection records written before HALTED, so no record waits",
             ring_detections, PressureDetections);

    // Taken records wait in the queue of four, counted
    apb.read(BNG_REG_CNT_DETECTIONS, detections);
    apb.read(BNG_REG_CNT_DECODES, decodes);
    if (detections < ring_detections || detections > ring_detections + HaltedRecordsMax)
      bng_log::error($sformatf("halt_pressure: CNT_DETECTIONS %0d at HALTED with %0d detection records in the ring, the queue holds %0d",
                               detections, ring_detections, HaltedRecordsMax));
    if (decodes < decodes_halt || decodes < detections)
      bng_log::error($sformatf("halt_pressure: CNT_DECODES %0d after the HALT, %0d at HALTED with CNT_DETECTIONS %0d",
                               decodes_halt, decodes, detections));

    // No burst with every channel ready, and the queue filled
    memory.aw_ready_percent = 100;
    memory.w_ready_percent = 100;
    aw_halted = axi_aw.size();
    env.cycles(rng.range(1500, 3000));
    if (axi_aw.size() != aw_halted)
      bng_log::error($sformatf("halt_pressure: %0d bursts while halted", axi_aw.size() - aw_halted));
    apb.expect_read(BNG_REG_RING_WR, wr);
    apb.read(BNG_REG_CNT_DETECTIONS, detections);
    apb.read(BNG_REG_CNT_DECODES, decodes);
    queued = PressureDetections - ring_detections;
    if (queued > HaltedRecordsMax) queued = HaltedRecordsMax;
    bng_log::note($sformatf("halt_pressure: %0d detection records in the ring, CNT_DETECTIONS %0d and CNT_DECODES %0d while halted",
                            ring_detections, detections, decodes));
    if (detections != ring_detections + queued)
      bng_log::error($sformatf("halt_pressure: CNT_DETECTIONS %0d while halted with %0d detection records in the ring, expected %0d queued",
                               detections, ring_detections, queued));
    if (decodes < detections || decodes - detections > decodes_predicted - PressureDetections)
      bng_log::error($sformatf("halt_pressure: CNT_DECODES %0d while halted with CNT_DETECTIONS %0d, %0d of %0d decodes find nothing",
                               decodes, detections, decodes_predicted - PressureDetections, decodes_predicted));
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_HALTED | BNG_STATUS_AXI_IDLE, BNG_STATUS_HALTED | BNG_STATUS_AXI_IDLE);

    // HALT cleared: the queued records first, then the rest of the
    // occasion and the cancelled GO's end record
    if (clear) begin
      aw_halted = axi_aw.size();
      apb.write(BNG_REG_CTRL, 0);
      limit = env.pvif.cycle + longint'(PressureTimeout);
      while (closed_read() < closed_before + 2 && env.pvif.cycle < limit) begin
        env.cycles(50);
        drain_build();
      end
      if (closed_read() != closed_before + 2)
        bng_log::error($sformatf("halt_pressure: %0d of 2 occasions closed %0d cycles after HALT was cleared",
                                 closed_read() - closed_before, PressureTimeout));
      if (axi_aw.size() - aw_halted < queued)
        bng_log::error($sformatf("halt_pressure: %0d bursts after HALT was cleared with %0d records queued",
                                 axi_aw.size() - aw_halted, queued));
      apb.read(BNG_REG_RING_WR, wr);
      if ((wr & BNG_RING_PTR_MASK) != memory.responses - responses_start)
        bng_log::error($sformatf("halt_pressure: RING_WR %05h after %0d write responses", wr,
                                 memory.responses - responses_start));
      apb.expect_read(BNG_REG_CNT_DETECTIONS, detections_read());
      apb.expect_read(BNG_REG_CNT_DECODES, decodes_predicted);
      if (detections_read() != PressureDetections)
        bng_log::error($sformatf("halt_pressure: %0d detection records after HALT was cleared, the model predicts %0d",
                                 detections_read(), PressureDetections));

      access = env.pvif.cycle + 2;
      timed_write(BNG_REG_CTRL, BNG_CTRL_HALT, access);
      wait_halted("after HALT was set again");
      if (count_after(axi_aw, access) != 0)
        bng_log::error($sformatf("halt_pressure: %0d bursts after HALT was set again with nothing queued",
                                 count_after(axi_aw, access)));
    end

    // Reset alone, then a fill and an APB read from its first cycle
    after = pressure_image(PressureAfterReset, 5000 + 100 * trial);
    stop_service_build();
    env.reset(4, 1'b0);
    sfw.forget();
    if (env.rif.rst_n !== 1'b1) @(posedge env.rif.rst_n);
    request = env.fill(0, after);
    request.gap_percent = 0;
    apb.read(BNG_REG_CTRL, value);
    if (value != 0) bng_log::error($sformatf("halt_pressure: CTRL read from the first cycle after reset: %08h", value));
    env.wait_reset_done();
    env.wait_fill(request, PressureTimeout, "fill from the first cycle after reset");
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0);
    apb.expect_read(BNG_REG_OCCASION, 0);
    apb.expect_read(BNG_REG_RING_WR, 0);
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, 0);
    apb.expect_read(BNG_REG_FILL_LEN0, after.llr.size());

    // New occasion with firmware serving the ring and random back-pressure
    memory.aw_ready_percent = 60;
    memory.w_ready_percent = 60;
    memory.b_delay_max = 8;
    if (scan_build) sfw.serve = 1'b1;
    else fw.serve = 1'b1;
    setup_ring_build(8, 4, BNG_IRQ_ALL);
    pressure_go(0, after, PressureAfterReset, decodes_predicted);
    if (scan_build) sfw.wait_closed(occasion_timeout, "occasion after reset");
    else fw.wait_closed(occasion_timeout, "occasion after reset");
    env.cycles(50);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, PressureAfterReset);
    apb.expect_read(BNG_REG_CNT_DECODES, decodes_predicted);
    stop_service_build();
  endtask

  // ==========================================================================
  // GO against a TLAST and against an ABORT
  // ==========================================================================

  // A GO meets the TLAST of its buffer's fill at offsets from -3 to 3
  // cycles. Whichever comes first, the fill completes and the occasion
  // searches it, so each occasion must match the model exactly with the
  // fill's length. Then CTRL.ABORT and a GO are written back to back, and
  // one cycle apart, while an occasion runs and another GO waits. The ABORT
  // stops the running occasion and cancels the waiting GO, and the new GO
  // waits for its fill and runs in full. Last, reads and GOs follow GO
  // writes at the smallest APB spacing.
  localparam int MeetCceLlrs = 40;
  localparam int MeetBeats   = 5;

  bng_occ_cfg  meet_cfg;
  bng_scan_cfg meet_scan_cfg;

  task automatic t_go_race();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    go_tlast();
    abort_go();
    pending_live();
    go_read_after();
    go_full_spacing();
  endtask

  // One AL 1 candidate (ue) or position (scan) at CCE 0 holds a codeword
  // inside the fill of five beats, and one at CCE 1 lies past it
  function bng_image meet_image(int seed);
    bng_image image = new(MeetBeats * 8);
    image.noise(rng, 20);
    if (!image.place(0, 12, MeetCceLlrs, RntiUe, seed, 0.0, JobNoiseless))
      $fatal(1, "go_race: model refused a codeword");
    if (scan_build) begin
      meet_scan_cfg = new();
      meet_scan_cfg.cce_llrs = MeetCceLlrs;
      meet_scan_cfg.n_cce = 2;
      meet_scan_cfg.sizes = '{12, 40, 100, 140};
      meet_scan_cfg.al_mask = 'b00001;
      meet_scan_cfg.size_mask = 'b0001;
    end else begin
      meet_cfg = new();
      meet_cfg.cce_llrs = MeetCceLlrs;
      meet_cfg.n_cce = 2;
      meet_cfg.sizes = '{12, 40, 100, 140};
      meet_cfg.set_rnti(0, RntiUe);
      meet_cfg.set_cand(0, 0, 0, 'b0001);
      meet_cfg.set_cand(1, 1, 0, 'b0001);
    end
    return image;
  endfunction

  task automatic meet_config();
    if (scan_build) meet_scan_cfg.write_to(apb);
    else meet_cfg.write_to(apb);
  endtask

  // The expectation of a GO, then the write with its access phase in cycle
  // access. Returns the detections the model predicts.
  task automatic meet_go(int buffer, bit reuse, bng_image image, int fill_len, longint unsigned access,
                         bit exact, output int detections, input bit at_once = 1'b0);
    int unsigned unused;
    bit error;
    meet_expect(buffer, reuse, image, fill_len, exact, detections);
    timed_access(1'b1, BNG_REG_GO, (buffer & BNG_GO_BUFFER_MASK) | (reuse ? BNG_GO_REUSE : 0), access, unused,
                 error, at_once);
    if (error) bng_log::error($sformatf("go_race: GO in cycle %0d refused", access));
  endtask

  // The expectation of a GO with the meeting configuration
  function void meet_expect(int buffer, bit reuse, bng_image image, int fill_len, bit exact,
                            output int detections);
    if (scan_build) begin
      bng_scan_expect occ = new(sfw.occasion + 1, buffer, meet_scan_cfg, image, fill_len,
                                reuse ? BNG_END_REUSED : 0);
      occ.predict();
      occ.exact = exact;
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
      detections = occ.predicted_detections();
    end else begin
      bng_expect occ = new(fw.occasion + 1, buffer, meet_cfg, image, fill_len, reuse ? BNG_END_REUSED : 0);
      occ.predict();
      occ.exact = exact;
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
      detections = occ.predicted_detections();
    end
  endfunction

  function void cancel_newest();
    if (scan_build) sfw.expected[$].cancel();
    else fw.expected[$].cancel();
  endfunction

  function int occasion_read();
    return scan_build ? sfw.occasion : fw.occasion;
  endfunction

  // Beats of image into buffer, all but the last back to back. The last
  // beat, with TLAST and TKEEP for the image's length, is offered from
  // cycle offer on.
  task automatic meet_fill(int buffer, bng_image image, longint unsigned offer, output longint unsigned taken);
    virtual bng_stream_if svif = env.svif;
    int beats = (image.llr.size() + 7) / 8;
    longint unsigned limit = env.pvif.cycle + 20000;
    if (!env.source.idle()) $fatal(1, "go_race: fill while the stream source is busy");
    for (int b = 0; b < beats; b++) begin
      @(negedge svif.clk_i);
      if (b == beats - 1) begin
        svif.tvalid = 1'b0;
        while (env.pvif.cycle < offer) @(negedge svif.clk_i);
      end
      svif.tvalid = 1'b1;
      svif.tuser = {buffer[0], b == 0};
      svif.tlast = b == beats - 1;
      svif.tkeep = 8'hFF;
      for (int j = 0; j < 8; j++) begin
        int i = 8 * b + j;
        svif.tdata[8*j+:8] = i < image.llr.size() ? image.llr[i] : 8'(rng.next32());
        if (b == beats - 1 && i >= image.llr.size()) svif.tkeep[j] = 1'b0;
      end
      forever begin
        #(SettlePs);
        if (svif.tready === 1'b1) break;
        if (env.pvif.cycle > limit) $fatal(1, "go_race: fill into buffer %0d stalled at beat %0d", buffer, b);
        @(negedge svif.clk_i);
      end
    end
    taken = env.pvif.cycle;
    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  task automatic meet_wait(string what);
    longint unsigned limit = env.pvif.cycle + 20000;
    while ((scan_build ? sfw.expected.size() : fw.expected.size()) > 0) begin
      if (env.pvif.cycle > limit) begin
        bng_log::error($sformatf("go_race: %s did not close", what));
        return;
      end
      env.cycles(50);
      drain_build();
    end
  endtask

  task automatic go_tlast();
    for (int offset = -3; offset <= 3; offset++) begin
      bng_image image = meet_image(4000 + offset);
      longint unsigned access;
      longint unsigned taken;
      int detections;
      int buffer = offset & 1;
      meet_config();
      access = env.pvif.cycle + 40;
      fork
        meet_go(buffer, 1'b0, image, image.llr.size(), access, 1'b1, detections);
        meet_fill(buffer, image, access + longint'(offset), taken);
      join
      if (int'(taken - access) != offset)
        bng_log::error($sformatf("go_race: TLAST wanted %0d cycles after the GO access phase, taken after %0d",
                                 offset, int'(taken - access)));
      if (detections != 1) $fatal(1, "go_race: the model predicts %0d detections, the test was built for 1", detections);
      meet_wait($sformatf("GO with TLAST %0d cycles after it", offset));
      apb.expect_read(buffer == 0 ? BNG_REG_FILL_LEN0 : BNG_REG_FILL_LEN1, image.llr.size());
      apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_PENDING | BNG_STATUS_BUSY | BNG_STATUS_VALID0 | BNG_STATUS_VALID1);
    end
    bng_log::note("go_race: GO against TLAST at offsets -3 to 3 done");
  endtask

  // Sixteen AL 2 jobs run on buffer 0, and a GO for buffer 1 waits
  task automatic abort_go();
    for (int gap = 0; gap < 2; gap++) begin
      bng_image image = pressure_image(PressureDetections, 4100 + 100 * gap);
      bng_image next = meet_image(4200 + gap);
      bng_fill request;
      longint unsigned access;
      longint unsigned unused;
      int unsigned counts;
      int decodes_predicted;
      int detections;

      env.fill_wait(0, image, request);
      pressure_go(0, image, PressureDetections, decodes_predicted);
      if (scan_build) sfw.expected[$].exact = 1'b0;
      else fw.expected[$].exact = 1'b0;
      meet_config();
      meet_go(1, 1'b0, next, next.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
      if (scan_build) sfw.expected[$].cancel();
      else fw.expected[$].cancel();
      env.cycles(300);

      access = env.pvif.cycle + 2;
      timed_write(BNG_REG_CTRL, BNG_CTRL_ABORT, access);
      meet_go(1, 1'b0, next, next.llr.size(), access + 2 + longint'(gap), 1'b1, detections, 1'b1);
      env.cycles(50);
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_PENDING, BNG_STATUS_PENDING);
      meet_fill(1, next, env.pvif.cycle + 5, unused);
      meet_wait($sformatf("ABORT and GO %0d cycles apart", gap));

      check_aborted(3);
    end
    bng_log::note("go_race: ABORT and GO back to back and one cycle apart done");
  endtask

  // The running occasion closed count occasions back ended with ABORTED
  function void check_aborted(int count);
    int unsigned counts = scan_build ? sfw.closed[sfw.closed.size()-count].end_seen[BNG_END_W_COUNTS] :
        fw.closed[fw.closed.size()-count].end_seen[BNG_END_W_COUNTS];
    if (((counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT & BNG_END_ABORTED) == 0)
      bng_log::error($sformatf("go_race: the running occasion ended without ABORTED, counts %08h", counts));
  endfunction

  // A GO waits for its fill while firmware rewrites every live register
  // with another set. The occasion must search with the values from before
  // the writes.
  task automatic pending_live();
    bng_image next = meet_image(4300);
    longint unsigned unused;
    int detections;
    meet_config();
    meet_go(0, 1'b0, next, next.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
    void'(pressure_image(4, 4301));
    if (scan_build) pressure_scan_cfg.write_to(apb);
    else pressure_cfg.write_to(apb);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_PENDING, BNG_STATUS_PENDING);
    meet_fill(0, next, env.pvif.cycle + 5, unused);
    meet_wait("GO with the live registers rewritten");
    bng_log::note("go_race: live registers rewritten behind a pending GO done");
  endtask

  // ==========================================================================
  // Transfers directly after a GO or CTRL write
  // ==========================================================================

  // A write, then two reads of one register at the smallest APB spacing.
  // The first read has its setup phase in the cycle after the write's
  // access phase and must return the value from before the write, the
  // second the value with the write's effect.
  task automatic read_pair(string what, int unsigned addr, int unsigned data, int unsigned read_addr,
                           int unsigned mask, int unsigned old_value, int unsigned new_value);
    longint unsigned access = env.pvif.cycle + 2;
    int unsigned unused;
    int unsigned first;
    int unsigned second;
    bit write_error;
    bit first_error;
    bit second_error;
    timed_access(1'b1, addr, data, access, unused, write_error);
    timed_access(1'b0, read_addr, 0, access + 2, first, first_error, 1'b1);
    timed_access(1'b0, read_addr, 0, access + 4, second, second_error, 1'b1);
    if (write_error || first_error || second_error)
      bng_log::error($sformatf("read after %s: PSLVERR %0d on the write, %0d and %0d on the reads", what,
                               write_error, first_error, second_error));
    if ((first & mask) != (old_value & mask))
      bng_log::error($sformatf("read after %s: %03h reads %08h in the directly following transfer, expected %08h under mask %08h",
                               what, read_addr, first, old_value, mask));
    if ((second & mask) != (new_value & mask))
      bng_log::error($sformatf("read after %s: %03h reads %08h in the transfer after, expected %08h under mask %08h",
                               what, read_addr, second, new_value, mask));
  endtask

  // A GO for buffer 1, which has no fill and waits, read back through
  // OCCASION and STATUS.PENDING
  task automatic go_read_after();
    bng_image next = meet_image(4400);
    int unsigned number;
    int detections;
    meet_config();
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_PENDING | BNG_STATUS_BUSY);

    number = occasion_read();
    meet_expect(1, 1'b0, next, next.llr.size(), 1'b1, detections);
    read_pair("GO", BNG_REG_GO, 1, BNG_REG_OCCASION, BNG_OCCASION_MASK, number, number + 1);
    cancel_newest();
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    meet_wait("GO cancelled by ABORT");

    meet_expect(1, 1'b0, next, next.llr.size(), 1'b1, detections);
    read_pair("GO", BNG_REG_GO, 1, BNG_REG_STATUS, BNG_STATUS_PENDING, 0, BNG_STATUS_PENDING);
    cancel_newest();
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    meet_wait("GO cancelled by ABORT");
    bng_log::note("go_race: reads directly after GO writes done");
  endtask

  // An occasion runs on buffer 0 while GOs for buffer 1 follow each other
  // at the smallest APB spacing. Each GO cancels the one before it, whose
  // end record waits behind the running occasion. The GO that would need
  // a fifth cancelled end record must be refused, judged against a
  // GO_FULL that counts the GO in the transfer directly before it.
  localparam int GoSpacingMax = 8;

  task automatic go_full_spacing();
    bng_image image = pressure_image(PressureDetections, 4500);
    bng_image next = meet_image(4501);
    bng_fill request;
    longint unsigned access;
    int unsigned unused;
    int unsigned number;
    int decodes_predicted;
    int detections;
    int refused = -1;
    int accepted;
    bit error;

    env.fill_wait(0, image, request);
    pressure_go(0, image, PressureDetections, decodes_predicted);
    if (scan_build) sfw.expected[$].exact = 1'b0;
    else fw.expected[$].exact = 1'b0;
    meet_config();
    number = occasion_read();
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_BUSY, BNG_STATUS_BUSY | BNG_STATUS_PENDING | BNG_STATUS_GO_FULL);

    access = env.pvif.cycle + 2;
    for (int k = 0; k < GoSpacingMax && refused < 0; k++) begin
      timed_access(1'b1, BNG_REG_GO, 1, access + 2 * longint'(k), unused, error, k > 0);
      if (error) refused = k;
      else begin
        if (k > 0) cancel_newest();
        meet_expect(1, 1'b0, next, next.llr.size(), 1'b1, detections);
      end
    end

    accepted = refused < 0 ? GoSpacingMax : refused;

    // The refused GO changed nothing, so the read after it shows the GO
    // two transfers back
    timed_access(1'b0, BNG_REG_STATUS, 0, access + 2 * (longint'(accepted) + 1), unused, error, 1'b1);
    if (error || (unused & (BNG_STATUS_PENDING | BNG_STATUS_GO_FULL)) != (BNG_STATUS_PENDING | BNG_STATUS_GO_FULL))
      bng_log::error($sformatf("go_race: STATUS %08h, PSLVERR %0d after the refused GO, PENDING and GO_FULL expected",
                               unused, error));
    bng_log::note($sformatf("go_race: GO %0d of a back-to-back run refused", refused + 1));
    if (refused != BNG_END_QUEUE_DEPTH + 1)
      bng_log::error($sformatf("go_race: back-to-back GOs behind a running occasion: GO %0d refused, expected GO %0d, the first that needs a cancelled end record beyond %0d",
                               refused + 1, BNG_END_QUEUE_DEPTH + 2, BNG_END_QUEUE_DEPTH));
    apb.expect_read(BNG_REG_OCCASION, number + accepted, BNG_OCCASION_MASK);
    if (refused >= 0) apb.write(BNG_REG_GO, 1, 1'b1);

    // ABORT may still cancel the pending GO into a fifth end record
    if (accepted > 0) cancel_newest();
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    meet_wait("back-to-back GOs");
    check_aborted(accepted + 1);
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_BUSY | BNG_STATUS_PENDING | BNG_STATUS_GO_FULL);
    bng_log::note("go_race: GOs at the smallest spacing against GO_FULL done");
  endtask

  // ==========================================================================
  // Reads directly after a CTRL write
  // ==========================================================================

  // A GO waits for a fill that never comes, and CTRL.ABORT cancels it, read
  // back through STATUS.PENDING. CTRL.HALT is then set and cleared with the
  // AXI master idle, read back through STATUS.HALTED. Each read pair must
  // return the value from before the write and then the new one.
  task automatic t_ctrl_read();
    bng_image next;
    int unsigned number;
    int detections;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    next = meet_image(4600);
    meet_config();
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_PENDING | BNG_STATUS_BUSY | BNG_STATUS_HALTED);

    for (int trial = 0; trial < 2; trial++) begin
      number = occasion_read();
      meet_go(1, 1'b0, next, next.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
      cancel_newest();
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_PENDING, BNG_STATUS_PENDING);
      if (trial == 0)
        read_pair("ABORT", BNG_REG_CTRL, BNG_CTRL_ABORT, BNG_REG_STATUS, BNG_STATUS_PENDING, BNG_STATUS_PENDING, 0);
      else
        read_pair("ABORT", BNG_REG_CTRL, BNG_CTRL_ABORT, BNG_REG_OCCASION, BNG_OCCASION_MASK, number + 1,
                  number + 1);
      meet_wait("GO cancelled by ABORT");
    end

    // HALT lives in the register block and shows in the very next read
    read_pair("HALT", BNG_REG_CTRL, BNG_CTRL_HALT, BNG_REG_STATUS, BNG_STATUS_HALTED, BNG_STATUS_HALTED,
              BNG_STATUS_HALTED);
    read_pair("HALT cleared", BNG_REG_CTRL, 0, BNG_REG_STATUS, BNG_STATUS_HALTED, 0, 0);
  endtask

  // ==========================================================================
  // APB transfer across a reset
  // ==========================================================================

  // A transfer has its setup phase at each cycle from three before the
  // reset is applied to five after it ends. One that completed before the
  // reset is undone by it. Any later one completes at the fourth rising
  // edge after rst_ni rises, or at once if its access phase comes later,
  // and then has its usual effect: a write of SIZE1 holds, a read of
  // RING_BASE returns the reset value, a write of an out-of-range CCE_LLRS
  // gives PSLVERR, and a reuse GO starts occasion 1, whose end record waits
  // for the ring to be set up. rst_ni rises at the edge that ends cycle
  // released, so the fourth edge after it ends cycle released + 4.
  localparam int ResetCycles    = 3;
  localparam int ResetSizeValue = 77;
  localparam int unsigned ResetBaseValue = 32'h1234_5640;

  typedef enum int {
    SPAN_WRITE,
    SPAN_READ,
    SPAN_ERROR,
    SPAN_GO
  } span_e;

  // A transfer with its setup phase in cycle setup that waits for PREADY,
  // and the cycle of the access phase that completed it
  task automatic span_access(bit write, int unsigned addr, int unsigned wdata, longint unsigned setup,
                             output int unsigned rdata, output bit error, output longint unsigned done);
    virtual bng_apb_if pvif = env.pvif;
    apb.lock.get();
    @(negedge pvif.clk_i);
    while (pvif.cycle < setup) @(negedge pvif.clk_i);
    pvif.psel = 1'b1;
    pvif.penable = 1'b0;
    pvif.pwrite = write;
    pvif.paddr = 12'(addr);
    pvif.pwdata = write ? wdata : rng.next32();
    pvif.pstrb = write ? 4'hF : 4'h0;
    @(negedge pvif.clk_i);
    pvif.penable = 1'b1;
    forever begin
      #(SettlePs);
      if (pvif.pready === 1'b1) break;
      @(negedge pvif.clk_i);
    end
    rdata = pvif.prdata;
    error = pvif.pslverr;
    done = pvif.cycle;
    @(negedge pvif.clk_i);
    apb.idle();
    apb.lock.put();
  endtask

  // Occasion 1 of a reuse GO after reset searches an empty buffer with the
  // reset configuration, so it writes its end record alone once the ring
  // is set up
  task automatic span_end_record();
    int unsigned wr;
    longint unsigned limit;
    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_scan_expect occ = new(1, 0, cfg, null, 0, BNG_END_REUSED);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = 1;
    end else begin
      bng_occ_cfg cfg = new();
      bng_expect occ = new(1, 0, cfg, null, 0, BNG_END_REUSED);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = 1;
    end
    setup_ring_build(MovedSlots, 0, 0);
    limit = env.pvif.cycle + 5000;
    do apb.read(BNG_REG_RING_WR, wr); while (wr == 0 && env.pvif.cycle < limit);
    if (wr == 0) bng_log::error("reset_apb: no end record after a GO held across the reset");
    drain_build();
    if ((scan_build ? sfw.expected.size() : fw.expected.size()) != 0)
      bng_log::error("reset_apb: the occasion of a GO held across the reset did not close");
  endtask

  task automatic t_reset_apb();
    string names[4] = '{"SIZE1 write", "RING_BASE read", "CCE_LLRS write out of range", "reuse GO"};
    int held = 0;
    int at_access = 0;
    int first_after = 0;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;

    for (int kind = SPAN_WRITE; kind <= SPAN_GO; kind++) begin
      for (int offset = -3; offset <= ResetCycles + 5; offset++) begin
        longint unsigned applied;
        longint unsigned released;
        longint unsigned setup;
        longint unsigned done;
        longint unsigned expected_done;
        int unsigned rdata;
        int unsigned value;
        bit error;
        bit undone;
        string what;

        apb.write(BNG_REG_RING_BASE, ResetBaseValue);
        applied = env.pvif.cycle + 8;
        setup = applied + longint'(offset);
        fork
          env.reset_at(applied, ResetCycles, released);
          case (span_e'(kind))
            SPAN_WRITE: span_access(1'b1, BNG_REG_SIZE0 + 4, ResetSizeValue, setup, rdata, error, done);
            SPAN_READ:  span_access(1'b0, BNG_REG_RING_BASE, 0, setup, rdata, error, done);
            SPAN_ERROR: span_access(1'b1, BNG_REG_CCE_LLRS, 12, setup, rdata, error, done);
            default:    span_access(1'b1, BNG_REG_GO, BNG_GO_REUSE, setup, rdata, error, done);
          endcase
        join
        env.wait_reset_done();

        // Done before the reset, held to the fourth edge, or later
        undone = setup + 1 < applied;
        if (undone) expected_done = setup + 1;
        else if (setup + 1 <= released + 4) expected_done = released + 4;
        else expected_done = setup + 1;
        what = $sformatf("reset_apb: %s with its setup phase %0d cycles from the reset (applied in cycle %0d, released in %0d)",
                         names[kind], offset, applied, released);
        if (done != expected_done)
          bng_log::error($sformatf("%s completed in cycle %0d, expected %0d", what, done, expected_done));
        if (!undone && setup <= released + 3) held++;
        if (setup + 1 == applied) at_access++;
        if (setup == released + 1) first_after++;

        apb.expect_read(BNG_REG_CCE_LLRS, BNG_RESET_CCE_LLRS);
        apb.expect_read(BNG_REG_RING_BASE, 0);
        apb.expect_read(BNG_REG_SIZE0, BNG_RESET_SIZE);

        case (span_e'(kind))
          SPAN_WRITE: begin
            apb.read(BNG_REG_SIZE0 + 4, value);
            if (error || value != (undone ? BNG_RESET_SIZE : ResetSizeValue))
              bng_log::error($sformatf("%s: PSLVERR %0d, SIZE1 reads %0d afterwards", what, error, value));
          end
          SPAN_READ: begin
            if (error || rdata != (undone ? ResetBaseValue : 0))
              bng_log::error($sformatf("%s: PSLVERR %0d, read %08h", what, error, rdata));
          end
          SPAN_ERROR: begin
            if (!error) bng_log::error($sformatf("%s: no PSLVERR", what));
          end
          default: begin
            if (error) bng_log::error($sformatf("%s: PSLVERR", what));
            apb.expect_read(BNG_REG_OCCASION, undone ? 0 : 1);
            if (!undone) span_end_record();
          end
        endcase
      end
    end

    if (at_access != 4 || first_after != 4 || held == 0)
      bng_log::error($sformatf("reset_apb: %0d transfers in their access phase at the reset and %0d from the first cycle after it, expected 4 of each",
                               at_access, first_after));
    bng_log::note($sformatf("reset_apb: %0d transfers held across the reset, %0d in their access phase when it was applied, %0d with the setup phase in the first cycle after it",
                            held, at_access, first_after));

    // The block still runs an occasion
    begin
      longint unsigned unused;
      quiet_memory();
      setup_ring_build(MovedSlots, 0, 0);
      fork
        watch_responses();
      join_none
      go_end_only(0, unused);
      wait_response(1, "occasion after the resets", unused);
      env.cycles(10);
      drain_build();
    end
  endtask

  // ==========================================================================
  // DISCARD of a buffer that is filling
  // ==========================================================================

  // A fill of 20 beats into buffer 1, its first beat offered at each cycle
  // from 3 before to 4 after a DISCARD1 access phase, and once 10 before.
  // The discard acts in the cycle after its access phase and finds the
  // buffer idle or filling, so it changes nothing: the fill completes,
  // FILL_LEN1 holds every LLR and no beat is dropped. Every other fill holds
  // a codeword, and the GO that follows must search exactly that fill.
  // Each first beat is taken in the cycle it is offered, so the sweep puts
  // it in the cycle the discard acts and in the cycles on either side.
  localparam int DiscardBeats = 20;

  task automatic discard_beats(int buffer, bng_image image, longint unsigned offer,
                               output longint unsigned first_taken, output longint unsigned last_taken);
    virtual bng_stream_if svif = env.svif;
    int beats = (image.llr.size() + 7) / 8;
    longint unsigned limit = offer + longint'(4 * beats + 1000);
    if (!env.source.idle()) $fatal(1, "discard_fill: fill while the stream source is busy");
    @(negedge svif.clk_i);
    while (env.pvif.cycle < offer) @(negedge svif.clk_i);
    for (int b = 0; b < beats; b++) begin
      if (b > 0) @(negedge svif.clk_i);
      svif.tvalid = 1'b1;
      svif.tuser = {buffer[0], b == 0};
      svif.tlast = b == beats - 1;
      svif.tkeep = 8'hFF;
      for (int j = 0; j < 8; j++) begin
        int i = 8 * b + j;
        svif.tdata[8*j+:8] = i < image.llr.size() ? image.llr[i] : 8'(rng.next32());
        if (b == beats - 1 && i >= image.llr.size()) svif.tkeep[j] = 1'b0;
      end
      forever begin
        #(SettlePs);
        if (svif.tready === 1'b1) break;
        if (env.pvif.cycle > limit) $fatal(1, "discard_fill: fill into buffer %0d stalled at beat %0d", buffer, b);
        @(negedge svif.clk_i);
      end
      if (b == 0) first_taken = env.pvif.cycle;
      last_taken = env.pvif.cycle;
    end
    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  task automatic t_discard_fill();
    int offsets[$] = '{-10, -3, -2, -1, 0, 1, 2, 3, 4};
    bit seen[int];
    int trial = 0;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(MovedSlots, 0, 0);

    foreach (offsets[k]) begin
      bng_image image = new(DiscardBeats * 8);
      longint unsigned access;
      longint unsigned first_taken;
      longint unsigned last_taken;
      int unsigned status;
      int detections;
      int offset;

      // The meeting configuration, with the codeword in every other fill
      void'(meet_image(5000 + k));
      image.noise(rng, 20);
      if (k % 2 == 0 && !image.place(0, 12, MeetCceLlrs, RntiUe, 5100 + k, 0.0, JobNoiseless))
        $fatal(1, "discard_fill: model refused a codeword");
      meet_config();

      access = env.pvif.cycle + 16;
      fork
        timed_write(BNG_REG_CTRL, BNG_CTRL_DISCARD1, access);
        discard_beats(1, image, access + longint'(offsets[k]), first_taken, last_taken);
      join
      offset = int'(first_taken) - int'(access);
      seen[offset] = 1'b1;
      if (first_taken != access + longint'(offsets[k]))
        bng_log::error($sformatf("discard_fill: first beat offered %0d cycles after the DISCARD1 access phase taken %0d cycles after it",
                                 offsets[k], offset));
      env.cycles(4);

      apb.read(BNG_REG_STATUS, status);
      if ((status & (BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1 | BNG_STATUS_FILLING1 | BNG_STATUS_OWNED1)) !=
          (BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1))
        bng_log::error($sformatf("discard_fill: first beat %0d cycles after the DISCARD1 access phase, STATUS %08h after the TLAST",
                                 offset, status));
      apb.expect_read(BNG_REG_FILL_LEN1, DiscardBeats * 8);
      apb.expect_read(BNG_REG_CNT_DROPPED, 0);
      apb.expect_read(BNG_REG_CNT_ABANDONED, 0);
      apb.expect_read(BNG_REG_IRQ_STATUS, 0, BNG_IRQ_DROPPED);

      meet_go(1, 1'b0, image, DiscardBeats * 8, env.pvif.cycle + 2, 1'b1, detections);
      if (k % 2 == 0 && detections == 0) $fatal(1, "discard_fill: the model misses the codeword of fill %0d", k);
      meet_wait("occasion on the fill");
      trial++;
    end

    if (!seen.exists(0) || !seen.exists(1) || !seen.exists(2))
      bng_log::error("discard_fill: first beats were not taken in the access phase and the two cycles after it");
    bng_log::note($sformatf("discard_fill: %0d fills with DISCARD1 around the first beat searched whole", trial));
  endtask

  // ==========================================================================
  // GO start against the last job hand-off
  // ==========================================================================

  // The replayed three-job occasion of the ABORT sweep is replaced by a
  // reuse GO for the same buffer t cycles after its own GO. The new
  // occasion starts in the cycle after its access phase. ABANDONED must be
  // set on the first occasion exactly when a job is left unissued, which
  // its end record shows against its skipped jobs and decode count, and the
  // second occasion must run in full. A bisection finds where ABANDONED
  // stops, and the window around it must give both outcomes.
  localparam int HandoffLate = 1003;

  task automatic t_go_handoff();
    bit outcome;
    int low = 3;
    int high = HandoffLate;
    int abandoned_count = 0;
    int complete_count = 0;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(MovedSlots, 0, 0);
    handoff_setup();
    handoff_jobs(3);

    go_handoff_trial(low, outcome);
    if (!outcome) begin
      bng_log::error($sformatf("go_handoff: a GO %0d cycles after the first one leaves it complete", low));
      return;
    end
    go_handoff_trial(high, outcome);
    if (outcome) begin
      bng_log::error($sformatf("go_handoff: a GO %0d cycles after the first one still abandons it", high));
      return;
    end
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      go_handoff_trial(middle, outcome);
      if (outcome) low = middle;
      else high = middle;
    end
    for (int t = low - 3; t <= high + 3; t++) begin
      if (t < 3) continue;
      go_handoff_trial(t, outcome);
      if (outcome) abandoned_count++;
      else complete_count++;
    end
    if (abandoned_count == 0 || complete_count == 0)
      bng_log::error($sformatf("go_handoff: a GO from %0d to %0d cycles after the first gives %0d abandoned and %0d complete occasions, the window missed the last hand-off",
                               low - 3, high + 3, abandoned_count, complete_count));
    bng_log::note($sformatf("go_handoff: a GO from %0d to %0d cycles after the first: %0d abandoned, %0d complete",
                            low - 3, high + 3, abandoned_count, complete_count));
  endtask

  // The first occasion is scored as an abandoned one and the second exactly
  task automatic go_handoff_trial(int t, output bit abandoned);
    int unsigned counts;
    int flags;
    handoff_go(1'b1);
    if (scan_build) sfw.expected[$].exact = 1'b0;
    else fw.expected[$].exact = 1'b0;
    handoff_expect(1'b1);
    timed_write(BNG_REG_GO, BNG_GO_REUSE, handoff_go_access + longint'(t));
    handoff_wait("occasion replaced by a GO");
    counts = scan_build ? sfw.closed[sfw.closed.size()-2].end_seen[BNG_END_W_COUNTS] :
        fw.closed[fw.closed.size()-2].end_seen[BNG_END_W_COUNTS];
    flags = int'((counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT);
    abandoned = (flags & BNG_END_ABANDONED) != 0;
    if ((flags & BNG_END_ABORTED) != 0)
      bng_log::error($sformatf("go_handoff: a GO %0d cycles after the first leaves it with flags %02h", t, flags));
  endtask

  // ==========================================================================
  // Register rules away from a race
  // ==========================================================================

  // A refused read returns 0. A CTRL write sets HALT to its own bit 1,
  // whatever else it carries. An ABORT with no occasion open changes
  // nothing, and the next GO takes the next number. A read leaves a
  // counter unchanged.
  task automatic t_reg_access();
    int unsigned refused[$] = '{'h074, 'h0FC, 'hFFC, 'h022, 'h1BD};
    int unsigned value;
    int unsigned number;
    longint unsigned access;
    longint unsigned taken;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();

    // Refused reads, among them registers of the other build with nonzero reset values
    if (scan_build) begin
      refused.push_back(BNG_REG_RNTI0);
      refused.push_back(BNG_REG_CAND0 + 4 * 47);
    end else begin
      refused.push_back(BNG_REG_SCAN_AL_MASK);
      refused.push_back(BNG_REG_SCAN_START);
    end
    foreach (refused[k]) begin
      apb.read(refused[k], value, 1'b1);
      if (value != 0) bng_log::error($sformatf("reg_access: refused read of %03h returns %08h", refused[k], value));
    end

    // HALT follows bit 1 of every CTRL write
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT);
    apb.expect_read(BNG_REG_CTRL, BNG_CTRL_HALT);
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
    apb.expect_read(BNG_REG_CTRL, 0);
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_HALTED);
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT | BNG_CTRL_DISCARD1 | BNG_CTRL_ABORT);
    apb.expect_read(BNG_REG_CTRL, BNG_CTRL_HALT);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_HALTED, BNG_STATUS_HALTED);
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    apb.expect_read(BNG_REG_CTRL, 0);
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_HALTED);

    // ABORT with nothing open
    setup_ring_build(64, 0, 0);
    apb.read(BNG_REG_OCCASION, number);
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    env.cycles(40);
    apb.expect_read(BNG_REG_OCCASION, number);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_AXI_IDLE);
    apb.expect_read(BNG_REG_RING_WR, 0);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);
    apb.expect_read(BNG_REG_CNT_SKIPPED, 0);
    go_end_only(0, access);
    wait_ring_wr(1, "end record of the GO after the idle ABORT");
    drain_build();
    expect_all_closed("reg_access");
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OCC_DONE);

    // Reads of a counter
    timed_beat(env.pvif.cycle + 2, 1'b0, 1'b0, 1'b0, taken);
    env.cycles(4);
    for (int k = 0; k < 3; k++) apb.expect_read(BNG_REG_CNT_DROPPED, 1);
    apb.write(BNG_REG_CNT_DROPPED, 32'hFFFF_FFFF);
    apb.expect_read(BNG_REG_CNT_DROPPED, 0);
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_DROPPED);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);
  endtask

  task automatic wait_ring_wr(int unsigned count, string what);
    int unsigned wr;
    longint unsigned limit = env.pvif.cycle + 5000;
    do apb.read(BNG_REG_RING_WR, wr); while ((wr & BNG_RING_PTR_MASK) != count && env.pvif.cycle < limit);
    if ((wr & BNG_RING_PTR_MASK) != count)
      bng_log::error($sformatf("%s: RING_WR reads %05h, %0d expected", what, wr, count));
  endtask

  function void expect_all_closed(string what);
    int open = scan_build ? sfw.expected.size() : fw.expected.size();
    if (open != 0) bng_log::error($sformatf("%s: %0d occasions without an end record", what, open));
  endfunction

  // ==========================================================================
  // Fill status
  // ==========================================================================

  // FILL_LEN, FILL_DONE and VALID across a fill, its discard, a partial
  // last beat and an overflow, and a first beat held by the valid flag
  // against the DISCARD that clears it. The discard acts in the cycle after its access phase,
  // and the held beat is taken in the cycle after that.
  localparam int DiscardTaken = 2;

  task automatic t_fill_status();
    int unsigned both = BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0 | BNG_STATUS_FILLING0 | BNG_STATUS_OWNED0 |
        BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1 | BNG_STATUS_FILLING1 | BNG_STATUS_OWNED1;
    int unsigned length;
    int unsigned irq;
    longint unsigned taken;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;

    // Fill of five beats, then its discard
    stream_block(4, 1'b0);
    timed_beat(env.pvif.cycle + 2, 1'b0, 1'b0, 1'b1, taken);
    env.cycles(4);
    apb.expect_read(BNG_REG_FILL_LEN0, 40);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0, both);
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_FILL_DONE0, both);
    apb.expect_read(BNG_REG_FILL_LEN0, 40);

    // Fill in progress
    stream_block(3, 1'b0);
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_FILLING0, both);
    apb.read(BNG_REG_FILL_LEN0, length);
    if (length != 24)
      bng_log::error($sformatf("fill_status: FILL_LEN0 reads %0d with 24 LLRs of a fill taken", length));
    timed_beat(env.pvif.cycle + 2, 1'b0, 1'b0, 1'b1, taken);
    env.cycles(4);
    apb.expect_read(BNG_REG_FILL_LEN0, 32);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0, both);
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);

    // TKEEP of the last beat counted by its set bits, none set included
    for (int k = 0; k < 2; k++) begin
      bit [7:0] keep = k == 0 ? 8'h00 : 8'h05;
      timed_beat(env.pvif.cycle + 2, 1'b1, 1'b0, 1'b0, taken);
      timed_beat(env.pvif.cycle + 2, 1'b0, 1'b0, 1'b1, taken, keep);
      env.cycles(4);
      apb.read(BNG_REG_FILL_LEN0, length);
      bng_log::note($sformatf("fill_status: TKEEP %02h on the TLAST beat gives FILL_LEN0 %0d", keep, length));
      if (length != 8 + $countones(keep))
        bng_log::error($sformatf("fill_status: TKEEP %02h on the TLAST beat of a two-beat fill gives FILL_LEN0 %0d",
                                 keep, length));
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0, both);
      apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
    end

    // Two beats past the store, OVERFLOW cleared between them
    stream_block(STORE_LLRS / 8, 1'b1);
    timed_beat(env.pvif.cycle + 2, 1'b0, 1'b1, 1'b0, taken);
    env.cycles(4);
    apb.expect_read(BNG_REG_IRQ_STATUS, BNG_IRQ_OVERFLOW);
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OVERFLOW);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);
    timed_beat(env.pvif.cycle + 2, 1'b0, 1'b1, 1'b1, taken);
    env.cycles(4);
    apb.read(BNG_REG_IRQ_STATUS, irq);
    if (irq != BNG_IRQ_OVERFLOW)
      bng_log::error($sformatf("fill_status: a second beat past the store leaves IRQ_STATUS %02h", irq));
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OVERFLOW);
    apb.expect_read(BNG_REG_FILL_LEN1, STORE_LLRS);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_FILL_DONE0 | BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, both);

    // First beat for valid buffer 1 against DISCARD1
    for (int offset = -4; offset <= 3; offset++) begin
      int wait_for = offset > DiscardTaken ? offset : DiscardTaken;
      longint unsigned access = env.pvif.cycle + 12;
      longint unsigned earliest = access + longint'(wait_for);
      fork
        timed_write(BNG_REG_CTRL, BNG_CTRL_DISCARD1, access);
        timed_beat(access + longint'(offset), 1'b1, 1'b1, 1'b1, taken);
      join
      bng_log::note($sformatf("fill_status: first beat offered %0d cycles after the DISCARD1 access phase, taken after %0d",
                              offset, int'(taken - access)));
      if (taken != earliest)
        bng_log::error($sformatf("fill_status: first beat offered %0d cycles after the DISCARD1 access phase taken after %0d, expected %0d",
                                 offset, int'(taken - access), int'(earliest - access)));
      env.cycles(4);
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_FILL_DONE0 | BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, both);
      apb.expect_read(BNG_REG_FILL_LEN1, 8);
    end
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
    apb.expect_read(BNG_REG_CNT_DROPPED, 0);
    apb.expect_read(BNG_REG_CNT_ABANDONED, 0);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);
  endtask

  // ==========================================================================
  // GO against DISCARD of its buffer
  // ==========================================================================

  // A GO without REUSE for valid buffer 1, with no job to run, and DISCARD1
  // in the transfer after it at the smallest spacing and one and two cycles
  // later. The GO was first, so its occasion starts on the fill and the
  // discard finds nothing to clear. With DISCARD1 first the valid flag is
  // gone, and the GO waits for a new fill.
  task automatic t_go_discard();
    int unsigned count = 0;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);

    for (int order = 0; order < 2; order++) begin
      bit go_first = order == 0;
      for (int gap = 2; gap <= 4; gap++) begin
        longint unsigned access;
        longint unsigned taken;
        int unsigned status;
        int unsigned rdata;
        bit error;

        timed_beat(env.pvif.cycle + 2, 1'b1, 1'b1, 1'b1, taken);
        env.cycles(4);
        empty_expect(1);
        access = env.pvif.cycle + 4;
        if (go_first) begin
          timed_write(BNG_REG_GO, 1, access);
          timed_access(1'b1, BNG_REG_CTRL, BNG_CTRL_DISCARD1, access + longint'(gap), rdata, error, 1'b1);
        end else begin
          timed_write(BNG_REG_CTRL, BNG_CTRL_DISCARD1, access);
          timed_access(1'b1, BNG_REG_GO, 1, access + longint'(gap), rdata, error, 1'b1);
        end
        if (error) bng_log::error($sformatf("go_discard: second write %0d cycles after the first refused", gap));
        env.cycles(30);
        apb.read(BNG_REG_STATUS, status);
        bng_log::note($sformatf("go_discard: %s first, the other %0d cycles later: STATUS %08h",
                                go_first ? "GO" : "DISCARD1", gap, status));
        if ((status & (BNG_STATUS_PENDING | BNG_STATUS_VALID1)) != (go_first ? 0 : BNG_STATUS_PENDING))
          bng_log::error($sformatf("go_discard: %s first, the other %0d cycles later, leaves STATUS %08h",
                                   go_first ? "GO" : "DISCARD1", gap, status));
        if (!go_first) begin
          apb.expect_read(BNG_REG_RING_WR, count);
          timed_beat(env.pvif.cycle + 2, 1'b1, 1'b1, 1'b1, taken);
        end
        count++;
        wait_ring_wr(count, "go_discard");
        drain_build();
        expect_all_closed("go_discard");
      end
    end
  endtask

  // The expectation of a GO without REUSE while the live registers hold
  // their reset values, which give no job, on a one-beat fill
  function void empty_expect(int buffer);
    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_scan_expect occ = new(sfw.occasion + 1, buffer, cfg, null, 8, 0);
      occ.predict();
      sfw.expected.push_back(occ);
      sfw.occasion = (sfw.occasion + 1) % 65536;
    end else begin
      bng_occ_cfg cfg = new();
      bng_expect occ = new(fw.occasion + 1, buffer, cfg, null, 8, 0);
      occ.predict();
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;
    end
  endfunction

  // ==========================================================================
  // DISCARD against a running search
  // ==========================================================================

  // DISCARD1 is written t cycles after the GO of an occasion on buffer 1,
  // with the first beat of the next fill into buffer 1 offered in the same
  // cycle. A buffer that is owned or filling ignores the discard, so the
  // occasion must search its own fill exactly, and the next fill must wait
  // for the release, stay valid and be searched exactly by the GO after it.
  // A first beat taken after the cycle the discard acts shows that the
  // buffer was owned then, and some trials must show it.
  task automatic t_discard_owned();
    int delays[$] = '{2, 3, 4, 5, 6, 8, 10, 12, 16, 20, 24, 32, 40};
    int owned = 0;
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    void'(meet_image(5100));
    meet_config();

    foreach (delays[k]) begin
      bng_image current = meet_image(5200 + k);
      bng_image next = meet_image(5300 + k);
      longint unsigned access;
      longint unsigned first_taken;
      longint unsigned last_taken;
      int unsigned rdata;
      bit error;
      int detections;

      discard_beats(1, current, env.pvif.cycle + 2, first_taken, last_taken);
      env.cycles(4);
      access = env.pvif.cycle + 4;
      meet_go(1, 1'b0, current, current.llr.size(), access, 1'b1, detections);
      if (detections != 1) $fatal(1, "discard_owned: the model predicts %0d detections, the test was built for 1",
                                  detections);
      fork
        timed_access(1'b1, BNG_REG_CTRL, BNG_CTRL_DISCARD1, access + longint'(delays[k]), rdata, error, 1'b1);
        discard_beats(1, next, access + longint'(delays[k]), first_taken, last_taken);
      join
      if (error) bng_log::error($sformatf("discard_owned: DISCARD1 %0d cycles after the GO refused", delays[k]));
      if (first_taken > access + longint'(delays[k]) + 1) owned++;
      bng_log::note($sformatf("discard_owned: DISCARD1 %0d cycles after the GO access phase, next first beat taken after %0d",
                              delays[k], int'(first_taken - access)));
      meet_wait($sformatf("occasion with DISCARD1 %0d cycles after its GO", delays[k]));
      env.cycles(4);
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1,
                      BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1 | BNG_STATUS_FILLING1 | BNG_STATUS_OWNED1 |
                      BNG_STATUS_PENDING | BNG_STATUS_BUSY);
      apb.expect_read(BNG_REG_FILL_LEN1, next.llr.size());
      meet_go(1, 1'b0, next, next.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
      meet_wait("occasion on the fill after the discard");
    end
    if (owned == 0) bng_log::error("discard_owned: no DISCARD1 acted while the search owned buffer 1");
    bng_log::note($sformatf("discard_owned: %0d of %0d discards acted while buffer 1 was owned", owned,
                            delays.size()));
  endtask

  // ==========================================================================
  // ABORT and DISCARD in one CTRL write
  // ==========================================================================

  // ABORT and DISCARDn in one write act as two writes of the same cycle, and
  // the discard sees buffer n as it stood before the ABORT. Buffer 1 is
  // idle, valid, filling or owned by the occasion that the ABORT stops. An
  // occasion of sixteen AL 2 jobs runs when the write is made, so the ABORT
  // leaves jobs unissued and its end record must carry ABORTED.
  localparam int AbortDelay = 300;

  localparam int unsigned BufferOneBits = BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1 | BNG_STATUS_FILLING1 |
      BNG_STATUS_OWNED1;

  task automatic t_abort_discard();
    fw.serve = 1'b0;
    sfw.serve = 1'b0;
    quiet_memory();
    setup_ring_build(64, 0, 0);
    abort_discard_none();
    abort_discard_idle();
    abort_discard_valid(1'b0);
    abort_discard_valid(1'b1);
    abort_discard_filling(-12);
    abort_discard_filling(1);
    abort_discard_owned();
    if (scan_build) abort_discard_held();
  endtask

  // Sixteen AL 2 jobs on buffer, scored as an abandoned occasion
  task automatic abort_running(int buffer, int seed);
    bng_image image = pressure_image(PressureDetections, seed);
    bng_fill request;
    int decodes;
    env.fill_wait(buffer, image, request);
    pressure_go(buffer, image, PressureDetections, decodes);
    if (scan_build) sfw.expected[$].exact = 1'b0;
    else fw.expected[$].exact = 1'b0;
  endtask

  // Beats of image into buffer, the first offered from cycle first_offer,
  // the middle ones back to back and the TLAST beat from cycle last_offer
  task automatic abort_fill(int buffer, bng_image image, longint unsigned first_offer,
                            longint unsigned last_offer, output longint unsigned first_taken);
    virtual bng_stream_if svif = env.svif;
    int beats = (image.llr.size() + 7) / 8;
    longint unsigned limit = last_offer + 2000;
    if (!env.source.idle()) $fatal(1, "abort_discard: fill while the stream source is busy");
    @(negedge svif.clk_i);
    while (env.pvif.cycle < first_offer) @(negedge svif.clk_i);
    for (int b = 0; b < beats; b++) begin
      if (b > 0) @(negedge svif.clk_i);
      if (b == beats - 1 && b > 0) begin
        svif.tvalid = 1'b0;
        while (env.pvif.cycle < last_offer) @(negedge svif.clk_i);
      end
      svif.tvalid = 1'b1;
      svif.tuser = {buffer[0], b == 0};
      svif.tlast = b == beats - 1;
      svif.tkeep = 8'hFF;
      for (int j = 0; j < 8; j++) begin
        int i = 8 * b + j;
        svif.tdata[8*j+:8] = i < image.llr.size() ? image.llr[i] : 8'(rng.next32());
        if (b == beats - 1 && i >= image.llr.size()) svif.tkeep[j] = 1'b0;
      end
      forever begin
        #(SettlePs);
        if (svif.tready === 1'b1) break;
        if (env.pvif.cycle > limit) $fatal(1, "abort_discard: fill into buffer %0d stalled at beat %0d", buffer, b);
        @(negedge svif.clk_i);
      end
      if (b == 0) first_taken = env.pvif.cycle;
    end
    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  // The occasion on the fill of buffer 1 is searched exactly
  task automatic abort_search(bng_image image, string what);
    int detections;
    meet_config();
    meet_go(1, 1'b0, image, image.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
    if (detections != 1) $fatal(1, "abort_discard: the model predicts %0d detections, the test was built for 1",
                                detections);
    meet_wait(what);
  endtask

  function int unsigned abort_write(int buffer);
    return BNG_CTRL_ABORT | (buffer == 0 ? BNG_CTRL_DISCARD0 : BNG_CTRL_DISCARD1);
  endfunction

  // No occasion open, buffer 0 valid and buffer 1 idle. The ABORT changes
  // nothing and the discard clears VALID0 from the second transfer after it.
  task automatic abort_discard_none();
    longint unsigned taken;
    longint unsigned access;
    int unsigned number;
    timed_beat(env.pvif.cycle + 2, 1'b1, 1'b0, 1'b1, taken);
    env.cycles(4);
    apb.read(BNG_REG_OCCASION, number);
    read_pair("ABORT, DISCARD0 and DISCARD1 with no occasion open", BNG_REG_CTRL,
              BNG_CTRL_ABORT | BNG_CTRL_DISCARD0 | BNG_CTRL_DISCARD1, BNG_REG_STATUS, BNG_STATUS_VALID0,
              BNG_STATUS_VALID0, 0);
    env.cycles(40);
    apb.expect_read(BNG_REG_OCCASION, number);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_AXI_IDLE | BNG_STATUS_FILL_DONE0);
    apb.expect_read(BNG_REG_FILL_LEN0, 8);
    apb.expect_read(BNG_REG_FILL_LEN1, 0);
    apb.expect_read(BNG_REG_RING_WR, 0);
    apb.expect_read(BNG_REG_IRQ_STATUS, 0);
    apb.expect_read(BNG_REG_CNT_SKIPPED, 0);
    go_end_only(0, access);
    wait_ring_wr(1, "end record of the GO after ABORT with no occasion open");
    drain_build();
    expect_all_closed("abort_discard");
    apb.write(BNG_REG_IRQ_STATUS, BNG_IRQ_OCC_DONE);
    bng_log::note("abort_discard: no occasion open, buffer 0 valid and buffer 1 idle done");
  endtask

  // Buffer 1 idle while an occasion runs on buffer 0. A fill into buffer 1
  // after the write is taken as offered and searched exactly.
  task automatic abort_discard_idle();
    bng_image next = meet_image(5400);
    longint unsigned access;
    longint unsigned first_taken;
    int unsigned prior;
    abort_running(0, 5410);
    apb.read(BNG_REG_STATUS, prior);
    if ((prior & BufferOneBits & ~BNG_STATUS_FILL_DONE1) != 0)
      bng_log::error($sformatf("abort_discard: STATUS %08h, buffer 1 not idle before the write", prior));
    env.cycles(AbortDelay);
    access = env.pvif.cycle + 2;
    timed_write(BNG_REG_CTRL, abort_write(1), access);
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, prior, BufferOneBits);
    meet_wait("occasion stopped with buffer 1 idle");
    check_aborted(1);
    abort_fill(1, next, env.pvif.cycle + 4, env.pvif.cycle + 12, first_taken);
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits);
    abort_search(next, "occasion on the fill after the write");
    bng_log::note("abort_discard: buffer 1 idle done");
  endtask

  // Buffer 1 valid while an occasion runs on buffer 0. The valid flag reads
  // set in the transfer directly after the write and clear in the transfer
  // after that. With held, a first beat for buffer 1 is offered before the
  // write and must be taken in the second cycle after its access phase.
  task automatic abort_discard_valid(bit held);
    bng_image fill = meet_image(5500 + held);
    longint unsigned first_taken;
    longint unsigned access;
    abort_fill(1, fill, env.pvif.cycle + 2, env.pvif.cycle + 8, first_taken);
    abort_running(0, 5520 + 20 * held);
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits);
    env.cycles(AbortDelay);
    if (held) begin
      longint unsigned taken;
      access = env.pvif.cycle + 12;
      fork
        timed_write(BNG_REG_CTRL, abort_write(1), access);
        timed_beat(access - 4, 1'b1, 1'b1, 1'b1, taken);
      join
      if (taken != access + longint'(DiscardTaken))
        bng_log::error($sformatf("abort_discard: first beat held by VALID1 taken %0d cycles after the ABORT and DISCARD1 access phase, expected %0d",
                                 int'(taken - access), DiscardTaken));
      env.cycles(4);
      apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits);
      apb.expect_read(BNG_REG_FILL_LEN1, 8);
      apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
    end else begin
      read_pair("ABORT and DISCARD1 with buffer 1 valid", BNG_REG_CTRL, abort_write(1), BNG_REG_STATUS,
                BufferOneBits, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BNG_STATUS_FILL_DONE1);
      apb.expect_read(BNG_REG_FILL_LEN1, fill.llr.size());
    end
    meet_wait("occasion stopped with buffer 1 valid");
    check_aborted(1);
    bng_log::note(held ? "abort_discard: buffer 1 valid, first beat held done" : "abort_discard: buffer 1 valid done");
  endtask

  // Buffer 1 filling for a GO that waits, while an occasion runs on buffer
  // 0. The ABORT cancels the waiting GO and the discard is ignored, so the
  // fill completes valid and the next GO searches it. first is the cycle of
  // the fill's first beat from the access phase, 1 being the cycle in which
  // the write acts.
  task automatic abort_discard_filling(int first);
    bng_image next = meet_image(5600 + first);
    longint unsigned access;
    longint unsigned first_taken;
    int detections;
    abort_running(0, 5620 + first);
    meet_config();
    meet_go(1, 1'b0, next, next.llr.size(), env.pvif.cycle + 2, 1'b1, detections);
    cancel_newest();
    env.cycles(AbortDelay);
    access = env.pvif.cycle + 20;
    fork
      timed_write(BNG_REG_CTRL, abort_write(1), access);
      abort_fill(1, next, access + longint'(first), access + 10, first_taken);
    join
    if (first_taken != access + longint'(first))
      bng_log::error($sformatf("abort_discard: first beat offered %0d cycles after the write taken after %0d", first,
                               int'(first_taken - access)));
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits | BNG_STATUS_PENDING);
    apb.expect_read(BNG_REG_FILL_LEN1, next.llr.size());
    meet_wait("occasion stopped with buffer 1 filling");
    abort_search(next, "occasion on the fill that the discard met");
    check_aborted(3);
    bng_log::note($sformatf("abort_discard: buffer 1 filling, first beat %0d cycles from the access phase, done", first));
  endtask

  // The occasion that the ABORT stops owns buffer 1, and the first beat of
  // the next fill waits for it. The discard finds the buffer owned with no
  // valid fill and is ignored, so the beat is taken once the buffer is
  // released, no earlier than the second cycle after the access phase, and
  // the fill ends valid and is searched.
  task automatic abort_discard_owned();
    bng_image next = meet_image(5700);
    longint unsigned access;
    longint unsigned first_taken;
    abort_running(1, 5710);
    env.cycles(AbortDelay);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_OWNED1, BufferOneBits & ~BNG_STATUS_FILL_DONE1);
    access = env.pvif.cycle + 20;
    fork
      timed_write(BNG_REG_CTRL, abort_write(1), access);
      abort_fill(1, next, access - 6, access + 2, first_taken);
    join
    bng_log::note($sformatf("abort_discard: first beat for owned buffer 1 taken %0d cycles after the access phase",
                            int'(first_taken - access)));
    if (first_taken < access + 2)
      bng_log::error($sformatf("abort_discard: first beat for owned buffer 1 taken %0d cycles after the ABORT and DISCARD1 access phase",
                               int'(first_taken - access)));
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits);
    apb.expect_read(BNG_REG_FILL_LEN1, next.llr.size());
    meet_wait("occasion stopped on buffer 1");
    check_aborted(1);
    abort_search(next, "occasion on the fill that waited");
    bng_log::note("abort_discard: buffer 1 owned done");
  endtask

  // Scan build only. A search of 100 AL 1 positions ends with SCAN_LIMIT
  // and holds buffer 1, and an occasion runs on buffer 0 when the write is
  // made. The ABORT leaves the hold in place and the discard ends it, so
  // OWNED1 reads set in the transfer directly after the write and clear in
  // the one after, and a fill into buffer 1 is then taken and searched.
  localparam int HeldPositions = 100;

  task automatic abort_discard_held();
    bng_scan_cfg cfg = new();
    bng_image image;
    bng_image next = meet_image(5800);
    bng_fill request;
    bng_scan_expect occ;
    longint unsigned first_taken;
    cfg.cce_llrs = MeetCceLlrs;
    cfg.n_cce = HeldPositions;
    cfg.sizes = '{12, 40, 100, 140};
    cfg.al_mask = 'b00001;
    cfg.size_mask = 'b0001;
    image = new(cfg.n_cce * cfg.cce_llrs);
    image.noise(rng, 20);
    env.fill_wait(1, image, request);
    sfw.go(cfg, 1, image, image.llr.size(), 1'b0, occ);
    if ((occ.end_words[BNG_END_W_COUNTS] & (BNG_END_SCAN_LIMIT << BNG_END_FLAGS_SHIFT)) == 0)
      $fatal(1, "abort_discard: the model does not end the occasion with SCAN_LIMIT");
    meet_wait("occasion that ends with SCAN_LIMIT");
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_OWNED1 | BNG_STATUS_FILL_DONE1,
                    BufferOneBits | BNG_STATUS_BUSY | BNG_STATUS_PENDING);

    abort_running(0, 5810);
    env.cycles(AbortDelay);
    read_pair("ABORT and DISCARD1 with buffer 1 held", BNG_REG_CTRL, abort_write(1), BNG_REG_STATUS,
              BNG_STATUS_OWNED1, BNG_STATUS_OWNED1, 0);
    meet_wait("occasion stopped with buffer 1 held");
    check_aborted(1);
    abort_fill(1, next, env.pvif.cycle + 4, env.pvif.cycle + 12, first_taken);
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1, BufferOneBits);
    abort_search(next, "occasion on the fill after the hold");
    bng_log::note("abort_discard: buffer 1 held after SCAN_LIMIT done");
  endtask

  // ==========================================================================
  // Counter saturation
  // ==========================================================================

  // Each counter in turn is preset a little below 2^32 - 1 with the others
  // cleared, and a mix of events that adds to every counter runs across the
  // limit. The preset counter must read 2^32 - 1 and every other counter
  // exactly its own events. CNT_SKIPPED is added once per end record, so its
  // preset leaves less room than the cancelled GO adds in one step.
  localparam int unsigned CounterMax = 32'hFFFF_FFFF;

  task automatic t_counter_saturate();
    int margins[NumCounters] = '{1, 1, 2, 1, 1, 1};
    string names[NumCounters] = '{"CNT_DECODES", "CNT_EARLY", "CNT_SKIPPED", "CNT_DETECTIONS", "CNT_DROPPED",
                                  "CNT_ABANDONED"};
    if (scan_build) begin
      sfw.identify(1'b1);
      sfw.setup_ring(RingBase, 64, 0);
    end else begin
      fw.identify();
      fw.setup_ring(RingBase, 64, 0);
    end

    for (int counter = 0; counter < NumCounters; counter++) begin
      int events[NumCounters];
      int unsigned seen;
      for (int k = 0; k < NumCounters; k++) apb.write(BNG_REG_CNT_DECODES + 4 * k, 0);
      preset_counter(counter, CounterMax - margins[counter]);
      for (int k = 0; k < NumCounters; k++)
        apb.expect_read(BNG_REG_CNT_DECODES + 4 * k, k == counter ? CounterMax - margins[counter] : 0);

      saturate_events(1000 * counter, events);
      if (events[counter] <= margins[counter])
        $fatal(1, "counter_saturate: %0d events of %s, the test needs more than %0d", events[counter],
               names[counter], margins[counter]);
      for (int k = 0; k < NumCounters; k++) begin
        int unsigned expected = k == counter ? CounterMax : events[k];
        apb.read(BNG_REG_CNT_DECODES + 4 * k, seen);
        if (seen != expected)
          bng_log::error($sformatf("counter_saturate: %s preset to 2^32 - 1 - %0d, %s reads %08h after %0d events, expected %08h",
                                   names[counter], margins[counter], names[k], seen, events[k], expected));
      end

      // Saturated and cleared
      apb.write(BNG_REG_CNT_DECODES + 4 * counter, rng.next32());
      apb.expect_read(BNG_REG_CNT_DECODES + 4 * counter, 0);
      bng_log::note($sformatf("counter_saturate: %s from 2^32 - 1 - %0d through %0d events done", names[counter],
                              margins[counter], events[counter]));
    end
  endtask

  // The counter's register is written on falling edges while the block is
  // idle, so no increment meets the preset
  task automatic preset_counter(int counter, int unsigned value);
    env.cycles(20);
    preset_value = value;
    preset_request = NumCounters'(1) << counter;
    env.cycles(2);
    preset_request = '0;
    env.cycles(2);
  endtask

  // A full occasion, a cancelled GO behind a reuse occasion, unmarked beats
  // and two cut fills. events gives each counter's increments in register
  // order.
  task automatic saturate_events(int seed, output int events[NumCounters]);
    bng_image image;
    bng_image cut = new(8 * 37);
    bng_image whole = new(8 * 20);
    bng_fill request;
    foreach (events[k]) events[k] = 0;
    if (scan_build) begin
      bng_scan_cfg cfg = new();
      bng_scan_expect occ;
      bng_scan_expect waiting;
      int unsigned order[$];
      cfg.n_cce = 24;
      cfg.sizes = '{40, 60, 100, 140};
      cfg.al_mask = 'b11100;
      cfg.size_mask = 'b0011;
      cfg.order(order);
      image = new(cfg.n_cce * cfg.cce_llrs);
      image.noise(rng, 25);
      for (int k = 0; k < 3; k++)
        void'(image.place(bng_scan_cfg::pos_cce(order[5 * k]) * cfg.cce_llrs, cfg.a(order[5 * k]),
                          cfg.e(order[5 * k]), 'h6100 + k, 6000 + seed + k, 0.0, JobNoiseless));
      env.fill_wait(0, image, request);
      sfw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
      sfw.wait_closed(occasion_timeout);
      events[0] += occ.predicted_decodes();
      events[1] += occ.predicted_early();
      events[2] += occ.predicted_skipped();
      events[3] += occ.predicted_detections();
      sfw.go(cfg, 1, image, image.llr.size(), 1'b0, waiting);
      sfw.go(cfg, 0, image, image.llr.size(), 1'b1, occ);
      waiting.cancel();
      sfw.wait_closed(occasion_timeout);
      events[0] += occ.predicted_decodes();
      events[1] += occ.predicted_early();
      events[2] += occ.predicted_skipped() + waiting.predicted_skipped();
      events[3] += occ.predicted_detections();
    end else begin
      bng_occ_cfg cfg = new();
      bng_expect occ;
      bng_expect waiting;
      cfg.n_cce = 32;
      cfg.sizes = '{40, 60, 100, 140};
      cfg.set_rnti(0, RntiUe);
      cfg.set_rnti(2, 'h0BAD);
      cfg.set_cand(0, 0, 3, 'b0011);
      cfg.set_cand(1, 8, 3, 'b0100);
      cfg.set_cand(2, 16, 2, 'b0001);
      cfg.set_cand(3, 16, 2, 'b0011);
      cfg.set_cand(4, 20, 1, 'b1000);
      cfg.set_cand(5, 22, 0, 'b0001);
      cfg.set_cand(6, 30, 2, 'b0001);
      image = new(cfg.n_cce * cfg.cce_llrs);
      image.noise(rng, 25);
      image.place_cand(cfg, 0, 1, RntiUe, 6001 + seed);
      image.place_cand(cfg, 2, 0, 'h0BAD, 6002 + seed);
      env.fill_wait(0, image, request);
      fw.go(cfg, 0, image, image.llr.size(), 1'b0, occ);
      fw.wait_closed(occasion_timeout);
      events[0] += occ.predicted_decodes();
      events[1] += ue_early(occ);
      events[3] += occ.predicted_detections();
      fw.go(cfg, 1, image, image.llr.size(), 1'b0, waiting);
      fw.go(cfg, 0, image, image.llr.size(), 1'b1, occ);
      waiting.cancel();
      fw.wait_closed(occasion_timeout);
      events[0] += occ.predicted_decodes();
      events[1] += ue_early(occ);
      events[2] += ue_jobs(cfg);
      events[3] += occ.predicted_detections();
    end

    // Stream events, the whole fill discarded after
    cut.noise(rng, 31);
    whole.noise(rng, 31);
    request = env.fill(1, cut, FILL_NO_MARKER);
    env.wait_fill(request, 20000, "unmarked beats");
    request = env.fill(0, cut, FILL_CUT, 11);
    request = env.fill(0, cut, FILL_CUT, 5);
    env.fill_wait(0, whole, request);
    env.cycles(10);
    events[4] += 37;
    events[5] += 2;
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
  endtask

endclass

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
    sfw = new(env.pvif, env.apb, env.memory);
    rng = new(seed ^ 64'h7265_6773);
    occasion_timeout = plusarg_int("OCC_TIMEOUT", 400000);
    fill_rows();
  endfunction

  static function bit has(string name);
    case (name)
      "reg_header", "reg_errors", "counters", "counter_clear": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run(string name);
    // Occasions of the scan build are checked by the scan firmware
    if (scan_build) begin
      fw.serve = 1'b0;
      sfw.serve = 1'b1;
      fork
        sfw.run();
      join_none
    end

    case (name)
      "reg_header":    t_header();
      "reg_errors":    t_errors();
      "counters":      t_counters();
      "counter_clear": t_counter_clear();
      default:         $fatal(1, "unknown register test %s", name);
    endcase

    if (sfw.expected.size() != 0)
      bng_log::error($sformatf("%0d scan occasions still open at the end", sfw.expected.size()));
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
            (value & BNG_BUILD_SCAN_MASK) != 32'(scan_build) || (cores != 1 && cores != 2))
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
  // Clear in the cycle of an increment
  // ==========================================================================

  // One dropped beat is placed at a range of cycles around an APB access to
  // CNT_DROPPED. A read returns the value at the end of its setup phase, so
  // it sees the increments of the cycles before the setup phase. A write
  // keeps the increment of its own cycle and later ones. The increment of
  // the setup cycle is therefore seen by neither, and every other by exactly
  // one of the two.
  task automatic t_counter_clear();
    bit visible[int];
    bit kept[int];
    int unsigned value;
    int lost[$];

    for (int offset = -8; offset <= 4; offset++) begin
      int accepted;
      bit seen;
      apb.write(BNG_REG_CNT_DROPPED, 0);
      env.cycles(20);
      beat_around_access(1'b0, offset, accepted, seen);
      visible[accepted] = seen;
      env.cycles(20);
      apb.expect_read(BNG_REG_CNT_DROPPED, 1);

      apb.write(BNG_REG_CNT_DROPPED, 0);
      env.cycles(20);
      beat_around_access(1'b1, offset, accepted, seen);
      env.cycles(20);
      apb.read(BNG_REG_CNT_DROPPED, value);
      if (value > 1) bng_log::error($sformatf("CNT_DROPPED reads %0d after one beat", value));
      kept[accepted] = value == 1;
    end

    foreach (visible[offset]) begin
      if (!kept.exists(offset)) continue;
      if (visible[offset] && kept[offset])
        bng_log::error($sformatf("a beat accepted %0d cycles from the access phase is both seen by a read and kept by a clearing write",
                                 offset));
      if (!visible[offset] && !kept[offset]) lost.push_back(offset);
    end
    foreach (visible[offset])
      foreach (kept[other])
        if ((visible[offset] && other < offset && kept[other]) || (kept[offset] && visible[other] && other > offset))
          bng_log::error($sformatf("beats at %0d and %0d cycles are seen out of order", offset, other));
    if (lost.size() != 1)
      bng_log::error($sformatf("%0d beat offsets (%p) are seen neither by a read nor by a clearing write, expected one: the increment of the setup cycle",
                               lost.size(), lost));
    else
      bng_log::note($sformatf("counter_clear: the beat %0d cycles from the access phase lands in the setup cycle, earlier ones are read, later ones kept",
                              lost[0]));
    if (visible.size() < 3 || lost.size() > 0 && (!visible.exists(lost[0] - 1) || !kept.exists(lost[0] + 1)))
      bng_log::error("the sweep did not cover the cycles around the access");
    apb.write(BNG_REG_CNT_DROPPED, 0);
  endtask

  // One access phase at a fixed cycle and one unmarked beat offered
  // offset cycles from it. Returns the cycle the beat was accepted, from
  // the access phase, and for a read whether the count had reached 1.
  task automatic beat_around_access(bit write, int offset, output int accepted, output bit seen);
    virtual bng_apb_if pvif = env.pvif;
    virtual bng_stream_if svif = env.svif;
    longint unsigned access_cycle;
    longint unsigned beat_cycle;
    int unsigned rdata;
    if (!env.source.idle()) $fatal(1, "counter_clear: the stream source is busy");

    apb.lock.get();
    @(negedge pvif.clk_i);
    fork
      begin
        repeat (8) @(negedge pvif.clk_i);
        pvif.psel = 1'b1;
        pvif.penable = 1'b0;
        pvif.pwrite = write;
        pvif.paddr = 12'(BNG_REG_CNT_DROPPED);
        pvif.pwdata = rng.next32();
        pvif.pstrb = write ? 4'hF : 4'h0;
        @(negedge pvif.clk_i);
        pvif.penable = 1'b1;
        access_cycle = pvif.cycle;
        #(SettlePs);
        if (pvif.pready !== 1'b1 || pvif.pslverr !== 1'b0)
          bng_log::error("CNT_DROPPED access without PREADY or with PSLVERR");
        rdata = pvif.prdata;
        @(negedge pvif.clk_i);
        pvif.psel = 1'b0;
        pvif.penable = 1'b0;
      end
      begin
        repeat (9 + offset) @(negedge pvif.clk_i);
        svif.tvalid = 1'b1;
        svif.tuser = 2'b00;
        svif.tlast = 1'b0;
        svif.tdata = {rng.next32(), rng.next32()};
        svif.tkeep = 8'hFF;
        forever begin
          #(SettlePs);
          if (svif.tready === 1'b1) break;
          @(negedge svif.clk_i);
        end
        beat_cycle = pvif.cycle;
        @(negedge svif.clk_i);
        svif.tvalid = 1'b0;
      end
    join
    apb.lock.put();
    accepted = int'(beat_cycle - access_cycle);
    seen = !write && rdata == 1;
    if (!write && rdata > 1) bng_log::error($sformatf("CNT_DROPPED reads %0d with one beat", rdata));
  endtask

endclass

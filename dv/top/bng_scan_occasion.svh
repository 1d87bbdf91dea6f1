// ============================================================================
// bng_scan_occasion.svh : scan-build occasion set-up and predicted records
// ============================================================================

class bng_scan_cfg;

  // First position of the search order (AL 16, CCE 0, size index 0)
  static int unsigned StartAll = BNG_AL_LOG2_MAX << BNG_SCAN_POS_AL_SHIFT;

  int          cce_llrs = CCE_LLRS_RESET;
  int          n_cce;
  int          sizes[NUM_SIZES];
  int unsigned al_mask = BNG_RESET_SCAN_AL_MASK;
  int unsigned size_mask = BNG_RESET_SCAN_SIZE_MASK;
  int unsigned threshold;
  int unsigned start = StartAll;

  function new();
    foreach (sizes[s]) sizes[s] = BNG_RESET_SIZE;
  endfunction

  function bng_scan_cfg copy();
    bng_scan_cfg other = new();
    other.cce_llrs = cce_llrs;
    other.n_cce = n_cce;
    other.sizes = sizes;
    other.al_mask = al_mask;
    other.size_mask = size_mask;
    other.threshold = threshold;
    other.start = start;
    return other;
  endfunction

  static function int unsigned pos(int al_log2, int first_cce, int size);
    return (al_log2 << BNG_SCAN_POS_AL_SHIFT) & BNG_SCAN_POS_AL_MASK |
        (first_cce << BNG_SCAN_POS_CCE_SHIFT) & BNG_SCAN_POS_CCE_MASK |
        (size << BNG_SCAN_POS_SIZE_SHIFT) & BNG_SCAN_POS_SIZE_MASK;
  endfunction

  static function int pos_al(int unsigned position);
    return (position & BNG_SCAN_POS_AL_MASK) >> BNG_SCAN_POS_AL_SHIFT;
  endfunction

  static function int pos_cce(int unsigned position);
    return (position & BNG_SCAN_POS_CCE_MASK) >> BNG_SCAN_POS_CCE_SHIFT;
  endfunction

  static function int pos_size(int unsigned position);
    return (position & BNG_SCAN_POS_SIZE_MASK) >> BNG_SCAN_POS_SIZE_SHIFT;
  endfunction

  static function string pos_name(int unsigned position);
    return $sformatf("AL %0d CCE %0d size %0d", 1 << pos_al(position), pos_cce(position),
                     pos_size(position));
  endfunction

  // Search order written from the interface document, independently of the
  // C model: AL 16 down, start CCE up, size index up, from SCAN_START on
  function void order(ref int unsigned positions[$]);
    int start_al = pos_al(start);
    positions.delete();
    for (int al_log2 = BNG_AL_LOG2_MAX; al_log2 >= 0; al_log2--) begin
      if (!al_mask[al_log2]) continue;
      for (int cce = 0; cce + (1 << al_log2) <= n_cce; cce += 1 << al_log2) begin
        for (int s = 0; s < NUM_SIZES; s++) begin
          bit earlier;
          if (!size_mask[s]) continue;
          if (start_al > BNG_AL_LOG2_MAX) earlier = 1'b0;
          else if (al_log2 != start_al) earlier = al_log2 > start_al;
          else if (cce != pos_cce(start)) earlier = cce < pos_cce(start);
          else earlier = s < pos_size(start);
          if (!earlier) positions.push_back(pos(al_log2, cce, s));
        end
      end
    end
  endfunction

  // Positions an occasion searches: every position up to its 96th decode,
  // invalid ones passed over without counting
  function int reach(int unsigned positions[$], int fill_len);
    int decodes = 0;
    foreach (positions[k]) begin
      int unsigned position = positions[k];
      if (decodes == BNG_SCAN_JOBS) return k;
      if (e(position) >= a(position) + BNG_CRC_LEN &&
          (pos_cce(position) + (1 << pos_al(position))) * cce_llrs <= fill_len)
        decodes++;
    end
    return positions.size();
  endfunction

  function int e(int unsigned position);
    return (1 << pos_al(position)) * cce_llrs;
  endfunction

  function int a(int unsigned position);
    return sizes[pos_size(position)];
  endfunction

  function void registers(ref int unsigned offsets[$], ref int unsigned values[$]);
    offsets.delete();
    values.delete();
    offsets.push_back(BNG_REG_CCE_LLRS);
    values.push_back(cce_llrs);
    offsets.push_back(BNG_REG_N_CCE);
    values.push_back(n_cce);
    foreach (sizes[s]) begin
      offsets.push_back(BNG_REG_SIZE0 + 4 * s);
      values.push_back(sizes[s]);
    end
    offsets.push_back(BNG_REG_SCAN_AL_MASK);
    values.push_back(al_mask);
    offsets.push_back(BNG_REG_SCAN_SIZE_MASK);
    values.push_back(size_mask);
    offsets.push_back(BNG_REG_SCAN_THRESHOLD);
    values.push_back(threshold);
    offsets.push_back(BNG_REG_SCAN_START);
    values.push_back(start);
  endfunction

  task automatic write_to(bng_apb_host apb);
    int unsigned offsets[$];
    int unsigned values[$];
    registers(offsets, values);
    foreach (offsets[k]) apb.write(offsets[k], values[k]);
  endtask

endclass

// ============================================================================
// Predicted records of one scan occasion
// ============================================================================

class bng_scan_expect;

  int              occasion;
  int              flags;
  bit              exact = 1'b1;
  bit              cancelled;
  int              buffer;
  bng_scan_cfg     cfg;
  bng_image        image;
  int              fill_len;

  // Every position from SCAN_START on, the first jobs of them searched,
  // with the number of decodes issued before each valid one
  int unsigned     positions[$];
  int              jobs;
  int              decode[$];
  int              invalid[$];
  bit              early[$];
  bit              unflagged[$];
  int              margin[$];
  int              rnti[$];
  bit              detected[$];
  bit              seen[$];
  record_t         words[$];
  record_t         end_words;

  record_t         end_seen;
  int              detections_seen;

  // Detections in arrival order, as job index and core
  int              seen_job[$];
  int              seen_core[$];
  longint unsigned go_cycle;
  bit              ended;

  function new(int occasion, int buffer, bng_scan_cfg cfg, bng_image image, int fill_len, int flags);
    this.occasion = occasion % 65536;
    this.buffer = buffer;
    this.cfg = cfg.copy();
    this.image = image;
    this.fill_len = fill_len;
    this.flags = flags;
  endfunction

  function void cancel();
    cancelled = 1'b1;
    exact = 1'b1;
    flags |= BNG_END_CANCELLED;
    predict();
  endfunction

  function void predict();
    chandle occ = bng_occ_scan_new();
    int unsigned offsets[$];
    int unsigned values[$];
    int unsigned order[$];

    cfg.registers(offsets, values);
    foreach (offsets[k]) bng_occ_scan_set_reg(occ, offsets[k], values[k]);
    if (image != null) begin
      int limit = fill_len < image.llr.size() ? fill_len : image.llr.size();
      for (int i = 0; i < limit; i++) bng_occ_scan_set_llr(occ, i, int'(image.llr[i]));
    end
    bng_occ_scan_set_fill_len(occ, fill_len);
    bng_occ_scan_set_number(occ, occasion);
    bng_occ_scan_set_flags(occ, flags & (BNG_END_CANCELLED | BNG_END_REUSED));
    jobs = bng_occ_scan_run(occ);

    positions.delete();
    for (int i = 0; i < bng_occ_scan_positions(occ); i++) positions.push_back(bng_occ_scan_position(occ, i));
    decode.delete();
    invalid.delete();
    early.delete();
    unflagged.delete();
    margin.delete();
    rnti.delete();
    detected.delete();
    seen.delete();
    words.delete();
    for (int j = 0; j < jobs; j++) begin
      record_t record = '0;
      decode.push_back(bng_occ_scan_job_decode(occ, j));
      invalid.push_back(bng_occ_scan_job_invalid(occ, j));
      early.push_back(1'(bng_occ_scan_job_early(occ, j)));
      unflagged.push_back(1'(bng_occ_scan_job_unflagged(occ, j)));
      margin.push_back(bng_occ_scan_job_margin(occ, j));
      rnti.push_back(bng_occ_scan_job_rnti(occ, j));
      detected.push_back(1'(bng_occ_scan_job_detected(occ, j)));
      seen.push_back(1'b0);
      if (detected[j]) for (int w = 0; w < 16; w++) record[w] = bng_occ_scan_job_word(occ, j, w);
      words.push_back(record);
    end
    for (int w = 0; w < 16; w++) end_words[w] = bng_occ_scan_end_word(occ, w);
    bng_occ_scan_free(occ);

    // The model's order against the testbench's own reading of the rule
    cfg.order(order);
    if (order != positions)
      $fatal(1, "%s: the scan model searches %0d positions, the testbench order has %0d", name(),
             positions.size(), order.size());
    if (!cancelled && jobs != cfg.reach(order, fill_len))
      $fatal(1, "%s: the scan model searches %0d positions, the testbench %0d", name(), jobs,
             cfg.reach(order, fill_len));
  endfunction

  function int job_of(int unsigned position);
    for (int j = 0; j < jobs; j++) if (positions[j] == position) return j;
    return -1;
  endfunction

  function int predicted_detections();
    int count = 0;
    foreach (detected[j]) count += detected[j];
    return count;
  endfunction

  function int predicted_decodes();
    int count = 0;
    foreach (invalid[j]) count += invalid[j] == 0;
    return count;
  endfunction

  function int predicted_early();
    int count = 0;
    foreach (early[j]) count += early[j];
    return count;
  endfunction

  function int predicted_skipped();
    return cancelled ? positions.size() : positions.size() - jobs;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function string name();
    return $sformatf("scan occasion %0d", occasion);
  endfunction

  function void check_detection(record_t record, int cores);
    int index = (record[BNG_DET_W_JOB] & BNG_DET_SCAN_JOB_MASK) >> BNG_DET_SCAN_JOB_SHIFT;
    int core = (record[BNG_DET_W_JOB] & BNG_DET_CORE_MASK) >> BNG_DET_CORE_SHIFT;
    int al_log2 = (record[BNG_DET_W_JOB] & BNG_DET_AL_MASK) >> BNG_DET_AL_SHIFT;
    int first_cce = (record[BNG_DET_W_JOB] & BNG_DET_CCE_MASK) >> BNG_DET_CCE_SHIFT;
    int size = (record[BNG_DET_W_JOB] & BNG_DET_SIZE_IDX_MASK) >> BNG_DET_SIZE_IDX_SHIFT;
    int unsigned position = bng_scan_cfg::pos(al_log2, first_cce, size);
    int seen_margin = int'(shortint'(record[BNG_DET_W_RNTI][31:16]));
    record_t masked = record;
    int job;

    detections_seen++;
    if (cancelled) begin
      bng_log::error($sformatf("%s: detection record of a cancelled occasion:%s", name(),
                               bng_expect::dump(record)));
      return;
    end

    // Rules that hold whatever the model says
    if (seen_margin < int'(cfg.threshold))
      bng_log::error($sformatf("%s: %s reported with margin %0d below the threshold %0d", name(),
                               bng_scan_cfg::pos_name(position), seen_margin, cfg.threshold));
    if (record[BNG_DET_W_SIZE][17:16] != 0 || record[BNG_DET_W_MERGED_LO] != 0 ||
        record[BNG_DET_W_MERGED_HI] != 0)
      bng_log::error($sformatf("%s: RNTI slot or merged mask set in a scan record:%s", name(),
                               bng_expect::dump(record)));

    job = job_of(position);
    if (job < 0 || decode[job] != index) begin
      bng_log::error($sformatf("%s: detection of job %0d at %s, which is not that job of the occasion:%s",
                               name(), index, bng_scan_cfg::pos_name(position), bng_expect::dump(record)));
      return;
    end
    if (invalid[job] != 0 || !detected[job]) begin
      bng_log::error($sformatf("%s: detection of job %0d at %s not predicted (model: invalid %0h, unflagged %0d, margin %0d, threshold %0d):%s",
                               name(), index, bng_scan_cfg::pos_name(position), invalid[job],
                               unflagged[job], margin[job], cfg.threshold, bng_expect::dump(record)));
      return;
    end
    if (seen[job]) begin
      bng_log::error($sformatf("%s: job %0d at %s reported twice", name(), index,
                               bng_scan_cfg::pos_name(position)));
      return;
    end
    seen[job] = 1'b1;
    seen_job.push_back(job);
    seen_core.push_back(core);
    if (core >= cores) bng_log::error($sformatf("%s: detection from core %0d of %0d", name(), core, cores));
    masked[BNG_DET_W_JOB] &= ~BNG_DET_CORE_MASK;
    if (masked != words[job])
      bng_log::error($sformatf("%s: scan detection record differs from the model\n  seen    %s\n  expected%s",
                               name(), bng_expect::dump(masked), bng_expect::dump(words[job])));
  endfunction

  function void check_end(record_t record);
    end_seen = record;
    ended = 1'b1;
    if (exact) begin
      if (record != end_words)
        bng_log::error($sformatf("%s: end record differs from the model\n  seen    %s\n  expected%s",
                                 name(), bng_expect::dump(record), bng_expect::dump(end_words)));
      foreach (detected[j])
        if (detected[j] && !seen[j])
          bng_log::error($sformatf("%s: predicted detection of job %0d at %s missing", name(), j,
                                   bng_scan_cfg::pos_name(positions[j])));
    end else begin
      bng_log::note($sformatf("%s closed after abandonment:%s", name(), bng_expect::dump(record)));
      check_consistency(record);
    end
  endfunction

  // Positions are issued in search order, so an abandoned occasion has
  // searched a prefix of its positions. Its length follows from the skipped
  // count, and every other field of the record follows from the prefix.
  local function void check_consistency(record_t record);
    int unsigned counts = record[BNG_END_W_COUNTS];
    int decodes = (counts & BNG_END_DECODES_MASK) >> BNG_END_DECODES_SHIFT;
    int early_count = (counts & BNG_END_EARLY_MASK) >> BNG_END_EARLY_SHIFT;
    int seen_flags = (counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT;
    int stop_flags = BNG_END_ABANDONED | BNG_END_ABORTED;
    int skipped = int'(record[BNG_END_W_SCAN_SKIPPED]);
    int searched = positions.size() - skipped;
    int decodes_prefix = 0;
    int early_prefix = 0;
    int invalid_prefix = 0;
    bit short_fill_prefix = 1'b0;
    int unsigned next = searched < positions.size() ? positions[searched] : bng_scan_cfg::StartAll;

    if (record[BNG_REC_W_HEADER] != end_words[BNG_REC_W_HEADER])
      bng_log::error($sformatf("%s: end record header %08h", name(), record[BNG_REC_W_HEADER]));
    for (int w = 5; w < 16; w++)
      if (record[w] != 0) bng_log::error($sformatf("%s: end record word %0d is %08h", name(), w, record[w]));
    if ((seen_flags & ~stop_flags & ~(BNG_END_SHORT_FILL | BNG_END_SCAN_LIMIT)) != (flags & ~stop_flags))
      bng_log::error($sformatf("%s: end flags %02h, expected %02h plus ABANDONED or ABORTED", name(),
                               seen_flags, flags));
    if (searched < 0 || searched > jobs) begin
      bng_log::error($sformatf("%s: %0d positions skipped of %0d, with %0d jobs in the occasion", name(),
                               skipped, positions.size(), jobs));
      return;
    end

    for (int j = 0; j < searched; j++) begin
      if (invalid[j] != 0) begin
        invalid_prefix++;
        if (invalid[j] == OccScanShortFill) short_fill_prefix = 1'b1;
      end else begin
        decodes_prefix++;
        early_prefix += early[j];
        if (detected[j] && !seen[j])
          bng_log::error($sformatf("%s: job %0d at %s was searched, and its predicted detection is missing",
                                   name(), j, bng_scan_cfg::pos_name(positions[j])));
      end
    end
    for (int j = searched; j < jobs; j++)
      if (seen[j])
        bng_log::error($sformatf("%s: job %0d at %s reported, but the end record has it skipped", name(), j,
                                 bng_scan_cfg::pos_name(positions[j])));

    if (decodes != decodes_prefix || early_count != early_prefix ||
        int'(record[BNG_END_W_SCAN_INVALID]) != invalid_prefix)
      bng_log::error($sformatf("%s: %0d positions searched give %0d decodes, %0d early, %0d invalid; the record has %0d, %0d, %0d",
                               name(), searched, decodes_prefix, early_prefix, invalid_prefix, decodes,
                               early_count, record[BNG_END_W_SCAN_INVALID]));
    if (record[BNG_END_W_SCAN_NEXT] != next)
      bng_log::error($sformatf("%s: first position not searched %04h, expected %04h after %0d positions",
                               name(), record[BNG_END_W_SCAN_NEXT], next, searched));
    if (((seen_flags & BNG_END_SHORT_FILL) != 0) != short_fill_prefix)
      bng_log::error($sformatf("%s: SHORT_FILL %0d, the searched positions give %0d", name(),
                               (seen_flags & BNG_END_SHORT_FILL) != 0, short_fill_prefix));
    if (((seen_flags & stop_flags) != 0) != (searched < jobs))
      bng_log::error($sformatf("%s: flags %02h with %0d of %0d jobs searched", name(), seen_flags, searched,
                               jobs));
  endfunction

endclass

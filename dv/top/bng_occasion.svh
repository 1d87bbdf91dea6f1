// ============================================================================
// bng_occasion.svh : occasion set-up, buffer images and predicted records
// ============================================================================

class bng_occ_cfg;

  int          cce_llrs = CCE_LLRS_RESET;
  int          n_cce;
  int          sizes[NUM_SIZES];
  int unsigned rntis[NUM_RNTI];
  int unsigned cands[NUM_CAND];

  function new();
    foreach (sizes[s]) sizes[s] = BNG_RESET_SIZE;
  endfunction

  function bng_occ_cfg copy();
    bng_occ_cfg other = new();
    other.cce_llrs = cce_llrs;
    other.n_cce = n_cce;
    other.sizes = sizes;
    other.rntis = rntis;
    other.cands = cands;
    return other;
  endfunction

  function void set_cand(int i, int first_cce, int al_log2, int size_mask);
    cands[i] = (first_cce << BNG_CAND_CCE_SHIFT) & BNG_CAND_CCE_MASK |
        (al_log2 << BNG_CAND_AL_SHIFT) & BNG_CAND_AL_MASK |
        (size_mask << BNG_CAND_SIZES_SHIFT) & BNG_CAND_SIZES_MASK;
  endfunction

  function void set_rnti(int slot, int value, bit valid = 1'b1);
    rntis[slot] = (value & BNG_RNTI_VALUE_MASK) | (valid ? BNG_RNTI_VALID : 0);
  endfunction

  function int first_cce(int i);
    return (cands[i] & BNG_CAND_CCE_MASK) >> BNG_CAND_CCE_SHIFT;
  endfunction

  function int al_log2(int i);
    return (cands[i] & BNG_CAND_AL_MASK) >> BNG_CAND_AL_SHIFT;
  endfunction

  function int size_mask(int i);
    return (cands[i] & BNG_CAND_SIZES_MASK) >> BNG_CAND_SIZES_SHIFT;
  endfunction

  function int e(int i);
    return (1 << al_log2(i)) * cce_llrs;
  endfunction

  function int rnti_value(int slot);
    return rntis[slot] & BNG_RNTI_VALUE_MASK;
  endfunction

  // Registers in the order firmware writes them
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
    foreach (rntis[r]) begin
      offsets.push_back(BNG_REG_RNTI0 + 4 * r);
      values.push_back(rntis[r]);
    end
    foreach (cands[i]) begin
      offsets.push_back(BNG_REG_CAND0 + 4 * i);
      values.push_back(cands[i]);
    end
  endfunction

  task automatic write_to(bng_apb_host apb);
    int unsigned offsets[$];
    int unsigned values[$];
    registers(offsets, values);
    foreach (offsets[k]) apb.write(offsets[k], values[k]);
  endtask

endclass

// ============================================================================
// Buffer image
// ============================================================================

class bng_image;

  byte llr[];

  function new(int size);
    llr = new[size];
  endfunction

  function void noise(bng_rng rng, int amplitude);
    foreach (llr[i]) llr[i] = 8'(rng.range(-amplitude, amplitude));
  endfunction

  // The stream LLRs of one model job at start. Returns 0 when the model
  // refuses the job.
  function bit place(int start, int a, int e, int rnti, int seed, real snr_db, int flags);
    chandle job = bng_dpi_job_new(a, e, rnti, seed, snr_db, flags);
    if (job == null) return 1'b0;
    if (start + e > llr.size()) $fatal(1, "codeword at %0d of %0d LLRs past the image", start, e);
    for (int k = 0; k < e; k++) llr[start+k] = 8'(bng_dpi_job_stream_llr(job, k));
    bng_dpi_job_free(job);
    return 1'b1;
  endfunction

  // A codeword for candidate i and size index s
  function void place_cand(bng_occ_cfg cfg, int i, int s, int rnti, int seed, real snr_db = 0.0,
                           int flags = JobNoiseless);
    if (!place(cfg.first_cce(i) * cfg.cce_llrs, cfg.sizes[s], cfg.e(i), rnti, seed, snr_db, flags))
      $fatal(1, "model refused a codeword for candidate %0d size %0d", i, s);
  endfunction

endclass

// ============================================================================
// Predicted records of one occasion
// ============================================================================

class bng_expect;

  int              occasion;
  int              flags;
  bit              exact = 1'b1;
  bit              cancelled;
  int              buffer;
  bng_occ_cfg      cfg;
  bng_image        image;
  int              fill_len;

  // Jobs in issue order, as the model merges them
  int              jobs;
  int              pairs;
  int              cand[$];
  int              size[$];
  int              first_pair[$];
  int              last_pair[$];
  longint unsigned merged[$];
  int              invalid[$];
  bit              detected[$];
  bit              early[$];
  int              rounds[$];
  bit              seen[$];
  record_t         words[$];
  record_t         end_words;
  longint unsigned used;

  // Detections in arrival order, as job index and core
  int              seen_job[$];
  int              seen_core[$];
  int              core_detections[2];

  record_t         end_seen;
  int              detections_seen;
  longint unsigned go_cycle;
  realtime         go_time;
  int unsigned     end_addr;
  longint unsigned end_cycle;
  bit              ended;

  function new(int occasion, int buffer, bng_occ_cfg cfg, bng_image image, int fill_len, int flags);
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

  // Runs the occasion model on the shadowed set and the buffer contents
  function void predict();
    chandle occ = bng_occ_new(0);
    int unsigned offsets[$];
    int unsigned values[$];

    cfg.registers(offsets, values);
    foreach (offsets[k]) bng_occ_set_reg(occ, offsets[k], values[k]);
    if (image != null) begin
      int limit = fill_len < image.llr.size() ? fill_len : image.llr.size();
      for (int i = 0; i < limit; i++) bng_occ_set_llr(occ, i, int'(image.llr[i]));
    end
    bng_occ_set_fill_len(occ, fill_len);
    bng_occ_set_number(occ, occasion);
    bng_occ_set_flags(occ, flags & (BNG_END_CANCELLED | BNG_END_REUSED));
    jobs = bng_occ_run(occ);
    pairs = bng_occ_pairs(occ);

    cand.delete();
    size.delete();
    first_pair.delete();
    last_pair.delete();
    merged.delete();
    invalid.delete();
    detected.delete();
    early.delete();
    rounds.delete();
    seen.delete();
    words.delete();
    for (int j = 0; j < jobs; j++) begin
      record_t record = '0;
      cand.push_back(bng_occ_job_cand(occ, j));
      size.push_back(bng_occ_job_size(occ, j));
      first_pair.push_back(bng_occ_job_first_pair(occ, j));
      last_pair.push_back(bng_occ_job_last_pair(occ, j));
      merged.push_back({32'(bng_occ_job_merged(occ, j, 1)), 32'(bng_occ_job_merged(occ, j, 0))});
      invalid.push_back(bng_occ_job_invalid(occ, j));
      detected.push_back(1'(bng_occ_job_detected(occ, j)));
      early.push_back(1'(bng_occ_job_early(occ, j)));
      rounds.push_back(bng_occ_job_rounds(occ, j));
      seen.push_back(1'b0);
      if (detected[j]) for (int w = 0; w < 16; w++) record[w] = bng_occ_job_word(occ, j, w);
      words.push_back(record);
    end
    for (int w = 0; w < 16; w++) end_words[w] = bng_occ_end_word(occ, w);
    used = {32'(bng_occ_used(occ, 1)), 32'(bng_occ_used(occ, 0))};
    bng_occ_free(occ);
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

  // ==========================================================================
  // Checks
  // ==========================================================================

  function string name();
    return $sformatf("occasion %0d", occasion);
  endfunction

  static function string dump(record_t record);
    string text = "";
    for (int w = 0; w < 16; w++) text = {text, $sformatf(" %08h", record[w])};
    return text;
  endfunction

  // Each core runs its jobs one after the other, core 0 from the front of
  // the order and core 1 from the back, so the detections of one core
  // arrive in its walking order.
  function void check_detection(record_t record, int cores);
    int cand_index = (record[BNG_DET_W_JOB] & BNG_DET_CAND_MASK) >> BNG_DET_CAND_SHIFT;
    int size_index = (record[BNG_DET_W_JOB] & BNG_DET_SIZE_IDX_MASK) >> BNG_DET_SIZE_IDX_SHIFT;
    int core = (record[BNG_DET_W_JOB] & BNG_DET_CORE_MASK) >> BNG_DET_CORE_SHIFT;
    record_t masked = record;
    int match = -1;

    detections_seen++;
    if (cancelled) begin
      bng_log::error($sformatf("%s: detection record of a cancelled occasion:%s", name(), dump(record)));
      return;
    end
    foreach (cand[j]) if (cand[j] == cand_index && size[j] == size_index) match = j;
    if (match < 0 || invalid[match] != 0 || !detected[match]) begin
      bng_log::error($sformatf("%s: detection of candidate %0d size %0d not predicted:%s", name(),
                               cand_index, size_index, dump(record)));
      return;
    end
    if (seen[match]) begin
      bng_log::error($sformatf("%s: candidate %0d size %0d reported twice", name(), cand_index,
                               size_index));
      return;
    end
    seen[match] = 1'b1;
    masked[BNG_DET_W_JOB] &= ~BNG_DET_CORE_MASK;
    if (masked != words[match])
      bng_log::error($sformatf("%s: detection record differs from the model\n  seen    %s\n  expected%s",
                               name(), dump(masked), dump(words[match])));
    if (core >= cores) begin
      bng_log::error($sformatf("%s: detection from core %0d of %0d", name(), core, cores));
      return;
    end

    for (int k = seen_job.size() - 1; k >= 0; k--) begin
      int other = seen_job[k];
      if (seen_core[k] != core) continue;
      if (core == 0 && first_pair[other] > first_pair[match] ||
          core == 1 && last_pair[other] < last_pair[match])
        bng_log::error($sformatf("%s: core %0d reported candidate %0d size %0d after candidate %0d size %0d, against its walking order",
                                 name(), core, cand_index, size_index, cand[other], size[other]));
      break;
    end
    seen_job.push_back(match);
    seen_core.push_back(core);
    core_detections[core]++;
  endfunction

  function void check_end(record_t record);
    end_seen = record;
    ended = 1'b1;
    if (cancelled || exact) begin
      if (record != end_words)
        bng_log::error($sformatf("%s: end record differs from the model\n  seen    %s\n  expected%s",
                                 name(), dump(record), dump(end_words)));
      foreach (detected[j])
        if (detected[j] && !seen[j])
          bng_log::error($sformatf("%s: predicted detection of candidate %0d size %0d missing", name(),
                                   cand[j], size[j]));
    end else begin
      bng_log::note($sformatf("%s closed after abandonment:%s", name(), dump(record)));
      check_fields(record);
    end
    if (!cancelled) check_split(record);
  endfunction

  // Fields of an abandoned occasion that do not depend on where it stopped
  local function void check_fields(record_t record);
    int unsigned counts = record[BNG_END_W_COUNTS];
    int seen_flags = (counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT;
    int stop_flags = BNG_END_ABANDONED | BNG_END_ABORTED;
    longint unsigned skipped = {16'd0, record[BNG_END_W_SKIPPED_HI][15:0], record[BNG_END_W_SKIPPED_LO]};

    if (record[BNG_REC_W_HEADER] != end_words[BNG_REC_W_HEADER])
      bng_log::error($sformatf("%s: end record header %08h", name(), record[BNG_REC_W_HEADER]));
    for (int w = 6; w < 16; w++)
      if (record[w] != 0) bng_log::error($sformatf("%s: end record word %0d is %08h", name(), w, record[w]));
    if (record[BNG_END_W_SKIPPED_HI][31:16] != 0 || record[BNG_END_W_INVALID_HI][31:16] != 0 ||
        counts[31:22] != 0)
      bng_log::error($sformatf("%s: reserved end-record bits set:%s", name(), dump(record)));

    // Flags the caller knows must match, and a stop flag goes with skips
    if ((seen_flags & ~stop_flags & ~BNG_END_SHORT_FILL) != (flags & ~stop_flags))
      bng_log::error($sformatf("%s: end flags %02h, expected %02h plus ABANDONED or ABORTED", name(),
                               seen_flags, flags));
    if ((skipped != 0) != ((seen_flags & stop_flags) != 0))
      bng_log::error($sformatf("%s: skipped %012h with end flags %02h, ABANDONED or ABORTED goes with skipped jobs",
                               name(), skipped, seen_flags));
  endfunction

  // Core 0 has taken every job reached at a pair below a and core 1 every
  // job reached at or above b. Some split must give exactly the skipped and
  // invalid masks, the counts, SHORT_FILL and the detections seen, with each
  // detection on a core that can have run it.
  local function void check_split(record_t record);
    int unsigned counts = record[BNG_END_W_COUNTS];
    int decodes = (counts & BNG_END_DECODES_MASK) >> BNG_END_DECODES_SHIFT;
    int early_count = (counts & BNG_END_EARLY_MASK) >> BNG_END_EARLY_SHIFT;
    bit short_flag = (((counts & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT) & BNG_END_SHORT_FILL) != 0;
    longint unsigned skipped = {16'd0, record[BNG_END_W_SKIPPED_HI][15:0], record[BNG_END_W_SKIPPED_LO]};
    longint unsigned invalid_seen = {16'd0, record[BNG_END_W_INVALID_HI][15:0], record[BNG_END_W_INVALID_LO]};
    int core0_last = -1;
    int core1_first = pairs;

    foreach (seen_job[k]) begin
      if (seen_core[k] == 0 && first_pair[seen_job[k]] > core0_last) core0_last = first_pair[seen_job[k]];
      if (seen_core[k] == 1 && last_pair[seen_job[k]] < core1_first) core1_first = last_pair[seen_job[k]];
    end

    for (int a = core0_last + 1; a <= core1_first; a++) begin
      for (int b = exact ? a : core1_first; b >= a; b--) begin
        if (split_fits(a, b, skipped, invalid_seen, decodes, early_count, short_flag)) return;
      end
    end
    bng_log::error($sformatf("%s: no split of the job order between core 0 and core 1 gives this end record and these detections:%s",
                             name(), dump(record)));
    foreach (seen_job[k])
      bng_log::note($sformatf("  detection %0d: candidate %0d size %0d (pairs %0d to %0d) from core %0d", k,
                              cand[seen_job[k]], size[seen_job[k]], first_pair[seen_job[k]],
                              last_pair[seen_job[k]], seen_core[k]));
  endfunction

  local function bit split_fits(int a, int b, longint unsigned skipped, longint unsigned invalid_seen,
                                int decodes, int early_count, bit short_flag);
    longint unsigned skip_mask = 0;
    longint unsigned invalid_mask = 0;
    int decode_total = 0;
    int early_total = 0;
    bit short_fill = 1'b0;

    for (int j = 0; j < jobs; j++) begin
      bit reached = first_pair[j] < a || last_pair[j] >= b;
      if ((invalid[j] & (OccOutside | OccShortCode)) != 0) begin
        invalid_mask |= merged[j];
      end else if (!reached) begin
        skip_mask |= merged[j];
        if (seen[j]) return 1'b0;
      end else if ((invalid[j] & OccShortFill) != 0) begin
        invalid_mask |= merged[j];
        short_fill = 1'b1;
      end else begin
        decode_total++;
        early_total += early[j];
        if (detected[j] != seen[j]) return 1'b0;
      end
    end
    return skip_mask == skipped && invalid_mask == invalid_seen && decode_total == decodes &&
        early_total == early_count && short_fill == short_flag;
  endfunction

endclass

// ============================================================================
// bng_top_scan_tests.svh : top-level tests of the scan build
// ============================================================================

class bng_top_scan_tests;

  localparam int unsigned RingBase = 32'h9000_0000;

  bng_top_env       env;
  bng_scan_firmware sfw;
  bng_apb_host      apb;
  bng_rng           rng;
  bit               scan_build;
  int               occasion_timeout;

  function new(bng_top_env env, longint unsigned seed, bit scan_build);
    this.env = env;
    this.scan_build = scan_build;
    apb = env.apb;
    sfw = env.sfw;
    rng = new(seed ^ 64'h7363_616E);
    occasion_timeout = plusarg_int("OCC_TIMEOUT", 400000);
    sfw.occasion_limit = plusarg_int("SCAN_OCC_LIMIT", sfw.occasion_limit);
  endfunction

  static function bit has(string name);
    case (name)
      "scan_rnti", "scan_threshold", "scan_limit", "scan_noise": return 1'b1;
      "scan_new_occasion", "scan_reset", "scan_reset_first":     return 1'b1;
      "scan_reset_held", "scan_both_finish":                     return 1'b1;
      default:                                                   return 1'b0;
    endcase
  endfunction

  task automatic run(string name);
    if (!scan_build) begin
      bng_log::error($sformatf("%s needs the scan build (VARIANT=scan)", name));
      return;
    end

    // This firmware serves the interrupts, so the ue scoreboard stays idle
    env.fw.serve = 1'b0;
    env.scan_scored = 1'b1;
    sfw.serve = 1'b1;
    fork
      sfw.run();
    join_none

    // The watchdog ends the test when an occasion overruns
    fork
      begin
        fork
          begin
            case (name)
              "scan_rnti":         t_rnti();
              "scan_threshold":    t_threshold();
              "scan_limit":        t_limit();
              "scan_noise":        t_noise();
              "scan_new_occasion": t_new_occasion();
              "scan_reset":        t_reset();
              "scan_reset_first":  t_reset_first();
              "scan_reset_held":   t_reset_held();
              "scan_both_finish":  t_both_finish();
              default:             $fatal(1, "unknown scan test %s", name);
            endcase
          end
          sfw.watch();
        join_any
        disable fork;
      end
    join

    if (sfw.expected.size() != 0)
      bng_log::error($sformatf("%0d scan occasions still open at the end", sfw.expected.size()));
    bng_log::note($sformatf("scan: %0d occasions closed, %0d records, %0d detections, longest occasion wait %0d cycles, limit %0d",
                            sfw.closed.size(), sfw.records, sfw.detections, sfw.longest_wait,
                            sfw.occasion_limit));
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function bng_scan_cfg cfg_base(int n_cce = 135, int cce_llrs = 108);
    bng_scan_cfg cfg = new();
    cfg.cce_llrs = cce_llrs;
    cfg.n_cce = n_cce;
    cfg.sizes = '{40, 60, 100, 140};
    cfg.al_mask = 'h1F;
    cfg.size_mask = 'b0001;
    cfg.threshold = 0;
    cfg.start = bng_scan_cfg::StartAll;
    return cfg;
  endfunction

  function bng_image image_noise(bng_scan_cfg cfg, int amplitude = 20);
    bng_image image = new(cfg.n_cce * cfg.cce_llrs);
    image.noise(rng, amplitude);
    return image;
  endfunction

  function int fill_len(bng_image image);
    return image.llr.size() > STORE_LLRS ? STORE_LLRS : image.llr.size();
  endfunction

  // A codeword sent at one position, decoded there at that position's size
  function bit plant(bng_scan_cfg cfg, bng_image image, int unsigned position, int rnti, int seed,
                     real snr_db = 0.0, int flags = JobNoiseless);
    return image.place(bng_scan_cfg::pos_cce(position) * cfg.cce_llrs, cfg.a(position), cfg.e(position),
                       rnti, seed, snr_db, flags);
  endfunction

  task automatic setup(int ring_size = 128);
    sfw.identify(1'b1);
    sfw.setup_ring(RingBase, ring_size, ring_size / 2);
  endtask

  task automatic fill_go(bng_scan_cfg cfg, bng_image image, int buffer, output bng_scan_expect occ);
    bng_fill request;
    env.fill_wait(buffer, image, request);
    sfw.go(cfg, buffer, image, fill_len(image), 1'b0, occ);
  endtask

  task automatic occasion(bng_scan_cfg cfg, bng_image image, int buffer, output bng_scan_expect occ);
    fill_go(cfg, image, buffer, occ);
    sfw.wait_closed(occasion_timeout);
  endtask

  task automatic wait_decodes(int count, int timeout);
    int unsigned value;
    longint unsigned limit = env.pvif.cycle + longint'(timeout);
    forever begin
      apb.read(BNG_REG_CNT_DECODES, value);
      if (value >= count) return;
      if (env.pvif.cycle > limit) begin
        bng_log::error($sformatf("%0d decodes not reached after %0d cycles", count, timeout));
        return;
      end
      env.cycles(50);
    end
  endtask

  // The model must find every noiseless planted codeword in one of the
  // occasions that searched the fill, or they do not test what they were
  // built for
  function void expect_recovered(bng_scan_expect sweep[$], int unsigned positions[$], int rntis[$]);
    foreach (positions[k]) begin
      bit found = 1'b0;
      foreach (sweep[i]) begin
        int j = sweep[i].job_of(positions[k]);
        if (j >= 0 && sweep[i].detected[j] && sweep[i].rnti[j] == rntis[k]) found = 1'b1;
      end
      if (!found)
        $fatal(1, "%s: the model does not recover RNTI %04h at %s", sweep[0].name(), rntis[k],
               bng_scan_cfg::pos_name(positions[k]));
    end
  endfunction

  function bit scan_limited(bng_scan_expect occ);
    return (occ.end_words[BNG_END_W_COUNTS] & (BNG_END_SCAN_LIMIT << BNG_END_FLAGS_SHIFT)) != 0;
  endfunction

  task automatic check_scan_reset_values();
    apb.expect_read(BNG_REG_SCAN_AL_MASK, BNG_RESET_SCAN_AL_MASK);
    apb.expect_read(BNG_REG_SCAN_SIZE_MASK, BNG_RESET_SCAN_SIZE_MASK);
    apb.expect_read(BNG_REG_SCAN_THRESHOLD, 0);
    apb.expect_read(BNG_REG_SCAN_START, bng_scan_cfg::StartAll);
    apb.expect_read(BNG_REG_OCCASION, 0);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS);
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    apb.expect_read(BNG_REG_CNT_SKIPPED, 0);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, 0);
    apb.expect_read(BNG_REG_RING_WR, 0);
  endtask

  // ==========================================================================
  // Recovered RNTIs
  // ==========================================================================

  // Random CORESETs, sizes and masks, with codewords of random RNTIs at
  // positions that do not share CCEs. A draw on which no codeword fits,
  // because no reachable position has E >= A + 24, is drawn again. A round
  // whose occasion ends with SCAN_LIMIT holds its buffer, so it is continued
  // with REUSE from the first position not searched until the order is
  // exhausted, as firmware sweeping the CORESET would. The last occasion
  // releases the buffer for the next fill into it.
  localparam int RntiDraws = 20;

  task automatic t_rnti();
    setup();
    for (int round = 0; round < 3; round++) begin
      bng_scan_cfg cfg;
      bng_image image;
      bng_scan_expect occ;
      bng_scan_expect sweep[$];
      int unsigned planted[$];
      int unsigned order[$];
      int rntis[$];
      int buffer = round % 2;
      int draw = 0;

      while (planted.size() == 0) begin
        if (draw == RntiDraws)
          $fatal(1, "scan_rnti: no codeword fits round %0d in %0d draws of its configuration", round, RntiDraws);
        if (draw > 0) bng_log::note($sformatf("scan_rnti: no codeword fits draw %0d of round %0d, drawn again", draw, round));
        draw++;
        rnti_draw(cfg, image, planted, rntis);
      end
      cfg.order(order);

      occasion(cfg, image, buffer, occ);
      sweep.push_back(occ);
      check_owned(occ, round);

      // Continuation of a held buffer
      while (scan_limited(occ)) begin
        if (sweep.size() >= order.size() / BNG_SCAN_JOBS + 1)
          $fatal(1, "scan_rnti: round %0d still ends with SCAN_LIMIT after %0d occasions on %0d positions", round,
                 sweep.size(), order.size());
        cfg.start = occ.end_words[BNG_END_W_SCAN_NEXT] & BNG_SCAN_POS_MASK;
        sfw.go(cfg, buffer, image, fill_len(image), 1'b1, occ);
        sfw.wait_closed(occasion_timeout);
        sweep.push_back(occ);
        check_owned(occ, round);
      end
      if (sweep.size() > 1)
        bng_log::note($sformatf("scan_rnti: round %0d held buffer %0d and took %0d occasions", round, buffer,
                                sweep.size()));

      expect_recovered(sweep, planted, rntis);
    end
  endtask

  // The buffer stays owned after SCAN_LIMIT and is free after any other end
  task automatic check_owned(bng_scan_expect occ, int round);
    int unsigned owned = occ.buffer == 0 ? BNG_STATUS_OWNED0 : BNG_STATUS_OWNED1;
    int unsigned valid = occ.buffer == 0 ? BNG_STATUS_VALID0 : BNG_STATUS_VALID1;
    int unsigned status;
    bit held = scan_limited(occ);
    apb.read(BNG_REG_STATUS, status);
    if ((status & (owned | valid | BNG_STATUS_BUSY | BNG_STATUS_PENDING)) != (held ? owned : 0))
      bng_log::error($sformatf("scan_rnti: round %0d, STATUS %08h after %s, expected buffer %0d %s", round, status,
                               occ.name(), occ.buffer, held ? "held" : "free"));
  endtask

  // One configuration and image, with up to six codewords planted
  task automatic rnti_draw(output bng_scan_cfg cfg, output bng_image image, ref int unsigned planted[$],
                           ref int rntis[$]);
    int unsigned order[$];
    bit used[int];
    int jobs;

    cfg = cfg_base(rng.range(16, 48), 16 + 4 * rng.range(5, 28));
    foreach (cfg.sizes[s]) cfg.sizes[s] = rng.range(A_MIN, A_MAX);
    cfg.al_mask = rng.range(1, 'h1F);
    cfg.size_mask = rng.range(1, 'hF);
    cfg.order(order);
    image = image_noise(cfg, rng.range(4, 31));
    jobs = cfg.reach(order, fill_len(image));

    for (int attempt = 0; attempt < 60 && planted.size() < 6 && jobs > 0; attempt++) begin
      int unsigned position = order[rng.range(0, jobs - 1)];
      int first = bng_scan_cfg::pos_cce(position);
      int al = 1 << bng_scan_cfg::pos_al(position);
      int rnti = rng.range(0, 'hFFFF);
      bit free = 1'b1;
      if (cfg.e(position) < cfg.a(position) + BNG_CRC_LEN) continue;
      for (int c = first; c < first + al; c++) if (used.exists(c)) free = 1'b0;
      if (!free) continue;
      if (!plant(cfg, image, position, rnti, rng.range(1, 1 << 20))) continue;
      for (int c = first; c < first + al; c++) used[c] = 1'b1;
      planted.push_back(position);
      rntis.push_back(rnti);
    end
  endtask

  // ==========================================================================
  // Threshold
  // ==========================================================================

  // One codeword whose margin m the model gives, searched again with
  // SCAN_THRESHOLD at m, m + 1, m - 1, 0 and the largest value
  task automatic t_threshold();
    bng_scan_cfg cfg = cfg_base(8);
    bng_image image;
    bng_scan_expect occ;
    bng_fill request;
    int unsigned target = bng_scan_cfg::pos(2, 0, 0);
    int thresholds[$];
    int margin = -1;
    setup();
    cfg.al_mask = 'b00100;
    cfg.sizes = '{60, 40, 100, 140};

    // A codeword with a margin inside the threshold range
    for (int attempt = 0; attempt < 40 && margin <= 0; attempt++) begin
      bng_scan_expect probe;
      image = image_noise(cfg);
      void'(plant(cfg, image, target, rng.range(0, 'hFFFF), 500 + attempt, rng.uniform(0.0, 3.0), 0));
      probe = new(0, 0, cfg, image, fill_len(image), 0);
      probe.predict();
      if (probe.unflagged[0] && probe.margin[0] > 0 && probe.margin[0] < 32767) margin = probe.margin[0];
    end
    if (margin <= 0) $fatal(1, "scan_threshold: no codeword with a margin between 1 and 32,766");
    bng_log::note($sformatf("scan_threshold: margin %0d at %s", margin, bng_scan_cfg::pos_name(target)));

    thresholds = '{margin, margin + 1, margin - 1, 0, 32767};
    env.fill_wait(0, image, request);
    foreach (thresholds[k]) begin
      cfg.threshold = thresholds[k];
      sfw.go(cfg, 0, image, fill_len(image), k > 0, occ);
      sfw.wait_closed(occasion_timeout);
      if (occ.detected[0] != (thresholds[k] <= margin))
        $fatal(1, "scan_threshold: the model reports margin %0d at threshold %0d", margin, thresholds[k]);
    end
  endtask

  // ==========================================================================
  // 96-decode limit
  // ==========================================================================

  // A 135-CCE CORESET at every AL has 259 positions of one size. Reuse GOs
  // continue from the first position not searched until every position was
  // searched once, with codewords on both sides of each cut.
  task automatic t_limit();
    bng_scan_cfg cfg = cfg_base(135);
    bng_image image = image_noise(cfg);
    bng_scan_expect occ;
    bng_fill request;
    int unsigned order[$];
    int unsigned searched[$];
    int unsigned planted[$];
    int rntis[$];
    int reported[int unsigned];
    int picks[$] = '{0, 95, 96, 191, 192, 258};
    int occasions = 0;
    setup();

    cfg.order(order);
    if (order.size() != 259) $fatal(1, "scan_limit: %0d positions, the test was built for 259", order.size());
    foreach (picks[k]) begin
      int rnti = 'h1000 + 'h111 * k;
      if (!plant(cfg, image, order[picks[k]], rnti, 600 + k)) $fatal(1, "scan_limit: codeword %0d refused", k);
      planted.push_back(order[picks[k]]);
      rntis.push_back(rnti);
    end

    env.fill_wait(0, image, request);
    do begin
      int unsigned counts;
      sfw.go(cfg, 0, image, fill_len(image), occasions > 0, occ);
      sfw.wait_closed(occasion_timeout);
      occasions++;
      for (int j = 0; j < occ.jobs; j++) begin
        searched.push_back(occ.positions[j]);
        if (occ.seen[j]) reported[occ.positions[j]] = reported.exists(occ.positions[j]) ?
            reported[occ.positions[j]] + 1 : 1;
      end
      counts = occ.end_seen[BNG_END_W_COUNTS];
      if ((counts & (BNG_END_SCAN_LIMIT << BNG_END_FLAGS_SHIFT)) == 0) break;
      cfg.start = occ.end_seen[BNG_END_W_SCAN_NEXT] & BNG_SCAN_POS_MASK;
    end while (occasions < 5);

    if (occasions != 3 || searched != order)
      bng_log::error($sformatf("scan_limit: %0d occasions searched %0d positions, expected 3 occasions covering all %0d once",
                               occasions, searched.size(), order.size()));
    foreach (planted[k])
      if (!reported.exists(planted[k]) || reported[planted[k]] != 1)
        bng_log::error($sformatf("scan_limit: codeword %04h at %s reported %0d times", rntis[k],
                                 bng_scan_cfg::pos_name(planted[k]),
                                 reported.exists(planted[k]) ? reported[planted[k]] : 0));

    // A start past the last position searches nothing
    cfg.start = bng_scan_cfg::pos(0, 135, 0);
    sfw.go(cfg, 0, image, fill_len(image), 1'b1, occ);
    sfw.wait_closed(occasion_timeout);
    if (occ.positions.size() != 0) $fatal(1, "scan_limit: positions after the last one");
  endtask

  // ==========================================================================
  // Noise
  // ==========================================================================

  // A noise decode that leaves an unflagged path almost always has a flagged
  // path of smaller metric, so its margin is negative and it must not be
  // reported at threshold 0. A second search at the largest non-negative
  // margin reports only the decodes at that margin.
  task automatic t_noise();
    bng_scan_cfg cfg = cfg_base(135);
    bng_image image;
    bng_scan_expect occ;
    bng_fill request;
    int margins[$];
    int negative = 0;
    setup();
    cfg.sizes = '{12, 40, 100, 140};
    cfg.size_mask = 'b0011;

    for (int attempt = 0; attempt < 20 && negative == 0; attempt++) begin
      bng_scan_expect probe;
      image = image_noise(cfg, rng.range(2, 31));
      probe = new(0, 0, cfg, image, fill_len(image), 0);
      probe.predict();
      margins.delete();
      for (int j = 0; j < probe.jobs; j++) if (probe.unflagged[j]) margins.push_back(probe.margin[j]);
      foreach (margins[k]) negative += margins[k] < 0;
    end
    if (negative == 0) $fatal(1, "scan_noise: no noise image leaves an unflagged path of negative margin");
    margins.sort();
    bng_log::note($sformatf("scan_noise: %0d unflagged decodes, %0d of negative margin, largest margin %0d",
                            margins.size(), negative, margins[$]));

    env.fill_wait(1, image, request);
    sfw.go(cfg, 1, image, fill_len(image), 1'b0, occ);
    sfw.wait_closed(occasion_timeout);
    if (occ.predicted_detections() != margins.size() - negative)
      $fatal(1, "scan_noise: the model reports %0d at threshold 0, %0d expected", occ.predicted_detections(),
             margins.size() - negative);

    cfg.threshold = margins[$] >= 0 ? margins[$] : 1;
    sfw.go(cfg, 1, image, fill_len(image), 1'b1, occ);
    sfw.wait_closed(occasion_timeout);
  endtask

  // ==========================================================================
  // New occasion in mid-scan
  // ==========================================================================

  // A GO on the other buffer abandons the running scan, a GO that waits for
  // its fill is cancelled by the next GO, and a reuse GO abandons again
  task automatic t_new_occasion();
    bng_scan_cfg cfg = cfg_base(135);
    bng_image first = image_noise(cfg);
    bng_image second = image_noise(cfg);
    bng_scan_expect old_occ;
    bng_scan_expect middle;
    bng_scan_expect waiting;
    bng_scan_expect occ;
    bng_fill request;
    int unsigned order[$];
    setup();
    cfg.order(order);
    for (int k = 0; k < 6; k++) void'(plant(cfg, first, order[3 * k], 'h2000 + k, 700 + k));
    void'(plant(cfg, second, order[10], 'h3000, 710));
    void'(plant(cfg, second, order[40], 'h3001, 711));

    env.fill_wait(1, second, request);
    fill_go(cfg, first, 0, old_occ);
    old_occ.exact = 1'b0;
    wait_decodes(3, occasion_timeout);

    cfg.threshold = 5;
    sfw.go(cfg, 1, second, fill_len(second), 1'b0, middle);
    middle.exact = 1'b0;
    env.cycles(3000);

    cfg.threshold = 0;
    cfg.start = order[8];
    sfw.go(cfg, 0, first, fill_len(first), 1'b0, waiting);
    sfw.go(cfg, 1, second, fill_len(second), 1'b1, occ);
    waiting.cancel();
    sfw.wait_closed(occasion_timeout);

    if (old_occ.ended && old_occ.end_seen[BNG_END_W_SCAN_SKIPPED] == 0)
      bng_log::error("scan_new_occasion: nothing was skipped, so the abandonment was not exercised");
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Reset after HALT and AXI_IDLE, then reset together with the memory
  // while decodes and record writes are in flight
  task automatic t_reset();
    bng_scan_cfg cfg = cfg_base(135);
    bng_image image = image_noise(cfg);
    bng_scan_expect occ;
    int unsigned order[$];
    setup();
    cfg.order(order);
    for (int k = 0; k < 8; k++) void'(plant(cfg, image, order[2 * k + 1], 'h4000 + k, 800 + k));

    fill_go(cfg, image, 0, occ);
    wait_decodes(2, occasion_timeout);
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT);
    sfw.serve = 1'b0;
    env.cycles(rng.range(0, 200));
    begin
      int unsigned value;
      longint unsigned limit = env.pvif.cycle + 2000;
      do apb.read(BNG_REG_STATUS, value); while ((value & BNG_STATUS_HALTED) == 0 && env.pvif.cycle < limit);
      if ((value & BNG_STATUS_HALTED) == 0) bng_log::error($sformatf("HALT: STATUS %08h", value));
    end
    env.reset();
    sfw.forget();
    env.wait_reset_done();
    sfw.serve = 1'b1;
    check_scan_reset_values();

    setup();
    fill_go(cfg, image, 1, occ);
    wait_decodes(4, occasion_timeout);
    env.cycles(rng.range(0, 300));
    sfw.serve = 1'b0;
    env.reset();
    sfw.forget();
    env.wait_reset_done();
    sfw.serve = 1'b1;
    check_scan_reset_values();

    setup();
    cfg.start = order[20];
    cfg.size_mask = 'b0011;
    occasion(cfg, image, 0, occ);
  endtask

  // An APB access and a stream beat in the first cycle after reset
  task automatic t_reset_first();
    bng_scan_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_scan_expect occ;
    bng_fill request;
    int unsigned value;
    int unsigned order[$];
    cfg.order(order);
    void'(plant(cfg, image, order[1], 'h5A5A, 901));

    env.reset();
    sfw.forget();
    request = env.fill(0, image);
    request.gap_percent = 0;
    fork
      apb.read(BNG_REG_SCAN_AL_MASK, value);
    join_none
    env.wait_reset_done();
    env.wait_fill(request, 20000, "fill from the first cycle after reset");
    apb.expect_read(BNG_REG_FILL_LEN0, fill_len(image));
    if (value != BNG_RESET_SCAN_AL_MASK)
      bng_log::error($sformatf("SCAN_AL_MASK read across the reset: %08h", value));

    setup();
    sfw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
    sfw.wait_closed(occasion_timeout);
    if (!occ.detected[1]) $fatal(1, "scan_reset_first: the model misses the codeword");
  endtask

  // ==========================================================================
  // Reset of a held buffer
  // ==========================================================================

  // An occasion of 100 AL 1 positions ends with SCAN_LIMIT and holds buffer
  // 0, and the next fill into buffer 0 waits. A calibration run finds where
  // STATUS.BUSY falls, which is where the hold begins, by reading STATUS back
  // to back, and the reset is then placed at each cycle from 3 before to 2
  // after it, on to the cycle after the end record's write address phase,
  // and once with the hold in place. Whatever the reset meets, it
  // forgets the occasion and releases the hold: the waiting first beat is
  // taken from the fourth rising edge after rst_ni rises, the fill completes,
  // and the registers read as after any reset. The occasion runs the same
  // cycles from an idle block every time, which each trial checks on the end
  // record's write address phase when the reset comes after it.
  localparam int HeldCces    = 100;
  localparam int HeldCceLlrs = 40;
  localparam int HeldReset   = 4;

  longint unsigned aw_cycles[$];

  task automatic watch_aw();
    forever begin
      @(negedge env.avif.clk_i);
      #(SettlePs + 1);
      if (env.avif.rst_ni && env.avif.awvalid === 1'b1 && env.avif.awready === 1'b1)
        aw_cycles.push_back(env.pvif.cycle);
    end
  endtask

  // STATUS read back to back until BUSY is clear. Gives the setup phases of
  // the last read with BUSY and of the first without.
  task automatic busy_fall(output longint unsigned last_busy, output longint unsigned first_idle);
    virtual bng_apb_if pvif = env.pvif;
    longint unsigned limit = pvif.cycle + longint'(occasion_timeout);
    last_busy = 0;
    first_idle = 0;
    apb.lock.get();
    @(negedge pvif.clk_i);
    forever begin
      longint unsigned setup = pvif.cycle;
      bit busy;
      pvif.psel = 1'b1;
      pvif.penable = 1'b0;
      pvif.pwrite = 1'b0;
      pvif.paddr = 12'(BNG_REG_STATUS);
      pvif.pwdata = rng.next32();
      pvif.pstrb = 4'h0;
      @(negedge pvif.clk_i);
      pvif.penable = 1'b1;
      #(SettlePs);
      if (pvif.pready !== 1'b1 || pvif.pslverr !== 1'b0) bng_log::error("scan_reset_held: STATUS read not completed at once");
      busy = (pvif.prdata & BNG_STATUS_BUSY) != 0;
      @(negedge pvif.clk_i);
      if (!busy) begin
        first_idle = setup;
        break;
      end
      last_busy = setup;
      if (pvif.cycle > limit) begin
        bng_log::error("scan_reset_held: STATUS.BUSY never fell");
        break;
      end
    end
    apb.idle();
    apb.lock.put();
  endtask

  // The fill that waited through the reset, and the registers after it
  task automatic held_after_reset(bng_fill request, bng_image image, longint unsigned released, string what);
    longint unsigned taken;
    env.wait_fill(request, 20000, what);
    taken = request.start_cycle - (env.svif.cycle - env.pvif.cycle);
    if (taken < released + 4)
      bng_log::error($sformatf("%s: the waiting first beat was taken in cycle %0d, rst_ni rose at the end of cycle %0d",
                               what, taken, released));
    env.cycles(4);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_VALID0 | BNG_STATUS_FILL_DONE0);
    apb.expect_read(BNG_REG_FILL_LEN0, fill_len(image));
    apb.expect_read(BNG_REG_OCCASION, 0);
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, 0);
    apb.expect_read(BNG_REG_SCAN_START, bng_scan_cfg::StartAll);
  endtask

  function bng_fill waiting_fill(bng_image image);
    bng_fill request = env.fill(0, image);
    request.gap_percent = 0;
    return request;
  endfunction

  task automatic t_reset_held();
    bng_scan_cfg cfg = cfg_base(HeldCces, HeldCceLlrs);
    bng_image image;
    bng_scan_expect occ;
    bng_fill request;
    int unsigned order[$];
    int unsigned status;
    longint unsigned last_busy;
    longint unsigned first_idle;
    longint unsigned released;
    int busy_offset;
    int end_offset;
    int last_offset;
    int records;
    int ended_before = 0;
    int running = 0;

    cfg.sizes = '{12, 40, 100, 140};
    cfg.al_mask = 'b00001;
    cfg.order(order);
    if (order.size() != HeldCces) $fatal(1, "scan_reset_held: %0d positions, the test was built for %0d", order.size(), HeldCces);
    image = image_noise(cfg);
    void'(plant(cfg, image, order[5], 'h6A00, 950));
    void'(plant(cfg, image, order[90], 'h6A01, 951));
    env.memory.aw_ready_percent = 100;
    env.memory.w_ready_percent = 100;
    env.memory.b_delay_max = 0;
    fork
      watch_aw();
    join_none

    // Calibration, and a reset with the hold in place
    setup();
    sfw.serve = 1'b0;
    env.fill_wait(0, image, request);
    sfw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
    if ((occ.end_words[BNG_END_W_COUNTS] & (BNG_END_SCAN_LIMIT << BNG_END_FLAGS_SHIFT)) == 0)
      $fatal(1, "scan_reset_held: the model does not end the occasion with SCAN_LIMIT");
    records = occ.predicted_detections() + 1;
    busy_fall(last_busy, first_idle);
    if (last_busy == 0) bng_log::error("scan_reset_held: STATUS.BUSY was never read set during the occasion");
    busy_offset = int'(first_idle - occ.go_cycle);
    env.cycles(100);
    sfw.drain();
    if (sfw.expected.size() != 0 || aw_cycles.size() < records)
      bng_log::error("scan_reset_held: the calibration occasion did not close");
    else end_offset = int'(aw_cycles[$] - occ.go_cycle);
    bng_log::note($sformatf("scan_reset_held: STATUS.BUSY read set %0d and clear %0d cycles after the GO, end record address phase %0d cycles after it",
                            int'(last_busy - occ.go_cycle), busy_offset, end_offset));

    apb.read(BNG_REG_STATUS, status);
    if ((status & (BNG_STATUS_OWNED0 | BNG_STATUS_BUSY | BNG_STATUS_VALID0 | BNG_STATUS_PENDING)) != BNG_STATUS_OWNED0)
      bng_log::error($sformatf("scan_reset_held: STATUS %08h after SCAN_LIMIT, expected buffer 0 held and nothing running", status));
    request = waiting_fill(image);
    env.cycles(300);
    if (request.started) bng_log::error("scan_reset_held: a first beat was taken into the held buffer");
    env.reset_at(env.pvif.cycle + 3, HeldReset, released);
    env.wait_reset_done();
    held_after_reset(request, image, released, "scan_reset_held: reset of the held buffer");

    // Reset around the start of the hold, and at least once after the end
    // record's address phase
    last_offset = end_offset - busy_offset + 1 > 2 ? end_offset - busy_offset + 1 : 2;
    if (last_offset > 12)
      bng_log::error($sformatf("scan_reset_held: the end record's address phase comes %0d cycles after BUSY reads clear",
                               end_offset - busy_offset));
    for (int d = -3; d <= last_offset && d <= 12; d++) begin
      longint unsigned applied;
      int first_aw = aw_cycles.size();
      string what = $sformatf("scan_reset_held: reset %0d cycles from where BUSY reads clear", d);
      setup();
      sfw.serve = 1'b0;
      sfw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
      request = waiting_fill(image);
      applied = occ.go_cycle + longint'(busy_offset) + longint'(d);
      env.reset_at(applied, HeldReset, released);
      if (aw_cycles.size() >= first_aw + records) begin
        ended_before++;
        if (aw_cycles[first_aw+records-1] != occ.go_cycle + longint'(end_offset))
          bng_log::error($sformatf("%s: the end record's address phase came %0d cycles after the GO, in calibration %0d",
                                   what, int'(aw_cycles[first_aw+records-1] - occ.go_cycle), end_offset));
      end else begin
        running++;
      end
      env.wait_reset_done();
      held_after_reset(request, image, released, what);
    end
    if (ended_before == 0 || running == 0)
      bng_log::error($sformatf("scan_reset_held: %0d resets after the end record and %0d before it, the sweep missed the end of the occasion",
                               ended_before, running));
    bng_log::note($sformatf("scan_reset_held: resets from %0d to %0d cycles from where BUSY reads clear, %0d after the end record's address phase and %0d before it",
                            -3, last_offset, ended_before, running));

    // The last fill is searched in full, and DISCARD0 ends the hold
    setup();
    sfw.serve = 1'b1;
    sfw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
    sfw.wait_closed(occasion_timeout);
    apb.read(BNG_REG_STATUS, status);
    if ((status & (BNG_STATUS_OWNED0 | BNG_STATUS_BUSY)) != BNG_STATUS_OWNED0)
      bng_log::error($sformatf("scan_reset_held: STATUS %08h after the last occasion, expected buffer 0 held", status));
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD0);
    env.cycles(2);
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_OWNED0 | BNG_STATUS_VALID0);
  endtask

  // ==========================================================================
  // Both cores completing in one cycle
  // ==========================================================================

  longint unsigned first_rise[2];
  bit              rise_taken[2];

  // First result of each core since rise_taken was cleared. The probe keeps
  // only the latest, and core 0 decodes a third position later.
  task automatic watch_rises();
    longint unsigned last[2] = result_rise;
    forever begin
      @(negedge env.pvif.clk_i);
      for (int core = 0; core < 2; core++) begin
        if (result_rise[core] != last[core] && !rise_taken[core]) begin
          first_rise[core] = result_rise[core];
          rise_taken[core] = 1'b1;
        end
        last[core] = result_rise[core];
      end
    end
  endtask

  // An 8-CCE CORESET at AL 4 with two sizes, searched from AL 4 CCE 0 size 1,
  // so that position (4, 0, 1) goes to core 0 and (4, 4, 0) to core 1, both
  // at E = 512 and both holding a codeword. The core 1 decode has its rate
  // recovery after the first, and a smaller payload in SIZE0 lets it end in
  // the cycle the core 0 decode ends, which each pair below does. When both
  // results rise together, the ring must hold the core 0 record and then the
  // core 1 record, and at least one occasion must reach that case.
  // +BOTH_SWEEP=<SIZE1> replaces the pairs with SIZE0 from 12 to 140, and the
  // log gives the cycle of each result.
  task automatic t_both_finish();
    int first[$] = '{140, 139, 120};
    int second[$] = '{95, 94, 61};
    int sweep = plusarg_int("BOTH_SWEEP", 0);
    int together = 0;
    setup();
    fork
      watch_rises();
    join_none
    if (sweep != 0) begin
      first.delete();
      second.delete();
      for (int a = A_MIN; a <= A_MAX; a++) begin
        first.push_back(sweep);
        second.push_back(a);
      end
    end

    foreach (first[k]) begin
      bng_scan_cfg cfg = cfg_base(8, 128);
      bng_image image;
      bng_scan_expect occ;
      int unsigned pair[2] = '{bng_scan_cfg::pos(2, 0, 1), bng_scan_cfg::pos(2, 4, 0)};
      int unsigned count = both_detect_count;

      cfg.sizes = '{second[k], first[k], 40, 140};
      cfg.al_mask = 'b00100;
      cfg.size_mask = 'b0011;
      cfg.start = pair[0];
      image = image_noise(cfg);
      foreach (pair[c])
        if (!plant(cfg, image, pair[c], 'h7A00 + 2 * k + c, 990 + 2 * k + c))
          $fatal(1, "scan_both_finish: codeword at %s refused", bng_scan_cfg::pos_name(pair[c]));
      rise_taken = '{1'b0, 1'b0};
      occasion(cfg, image, 0, occ);
      if (occ.jobs < 2 || occ.positions[0] != pair[0] || occ.positions[1] != pair[1] ||
          !occ.detected[0] || !occ.detected[1])
        $fatal(1, "scan_both_finish: the model does not detect both codewords of SIZE1 %0d and SIZE0 %0d",
               first[k], second[k]);

      bng_log::note($sformatf("scan_both_finish: SIZE1 %0d on core 0 and SIZE0 %0d on core 1, results %0d and %0d cycles after the GO, ring holds jobs %p from cores %p",
                              first[k], second[k], int'(first_rise[0] - occ.go_cycle),
                              int'(first_rise[1] - occ.go_cycle), occ.seen_job, occ.seen_core));
      if (both_detect_count == count) continue;
      together++;
      if (both_detect_count != count + 1 || occ.seen_job.size() < 2 || occ.seen_job[0] != 0 ||
          occ.seen_core[0] != 0 || occ.seen_job[1] != 1 || occ.seen_core[1] != 1)
        bng_log::error($sformatf("scan_both_finish: both cores completed detections in cycle %0d, and the ring holds jobs %p from cores %p, expected job 0 from core 0 and then job 1 from core 1",
                                 both_detect_cycle, occ.seen_job, occ.seen_core));
    end

    if (together == 0)
      bng_log::error($sformatf("scan_both_finish: no occasion of %0d ended both detecting decodes in one cycle",
                               first.size()));
    bng_log::note($sformatf("scan_both_finish: %0d of %0d occasions ended both detecting decodes in one cycle",
                            together, first.size()));
  endtask

endclass

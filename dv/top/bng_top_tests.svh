// ============================================================================
// bng_top_tests.svh : directed and random tests of bng_top
// ============================================================================

class bng_top_tests;

  localparam int unsigned RingBase = 32'h8000_0000;
  localparam int RntiUe = 'h4601;
  localparam int RequiredLatency = 13000;

  bng_top_env   env;
  bng_firmware  fw;
  bng_apb_host  apb;
  bng_rng       rng;
  int           occasion_timeout;

  function new(bng_top_env env, longint unsigned seed);
    this.env = env;
    fw = env.fw;
    apb = env.apb;
    rng = new(seed ^ 64'h7465_7374);
    occasion_timeout = plusarg_int("OCC_TIMEOUT", 400000);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function bng_occ_cfg cfg_base(int n_cce = 32, int cce_llrs = 108);
    bng_occ_cfg cfg = new();
    cfg.cce_llrs = cce_llrs;
    cfg.n_cce = n_cce;
    cfg.sizes = '{40, 60, 100, 140};
    cfg.set_rnti(0, RntiUe);
    return cfg;
  endfunction

  function bng_image image_noise(bng_occ_cfg cfg, int amplitude = 20);
    bng_image image = new(cfg.n_cce * cfg.cce_llrs);
    image.noise(rng, amplitude);
    return image;
  endfunction

  function int fill_len(bng_image image);
    return image.llr.size() > STORE_LLRS ? STORE_LLRS : image.llr.size();
  endfunction

  task automatic setup(int ring_size = 64, int watermark = 0);
    fw.identify();
    fw.setup_ring(RingBase, ring_size, watermark);
  endtask

  task automatic fill_go(bng_occ_cfg cfg, bng_image image, int buffer, output bng_expect occ);
    bng_fill request;
    env.fill_wait(buffer, image, request);
    fw.go(cfg, buffer, image, fill_len(image), 1'b0, occ);
  endtask

  task automatic occasion(bng_occ_cfg cfg, bng_image image, int buffer, output bng_expect occ);
    fill_go(cfg, image, buffer, occ);
    fw.wait_closed(occasion_timeout);
  endtask

  task automatic expect_detections(bng_expect occ, int count);
    if (occ.predicted_detections() != count)
      bng_log::error($sformatf("%s: the model predicts %0d detections, the test was built for %0d",
                               occ.name(), occ.predicted_detections(), count));
  endtask

  // Waits until the running occasion has reported at least one decode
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

  // STATUS is read back to back until the fill has started, so a fill that
  // starts on an owned buffer is seen as FILLING with OWNED.
  task automatic poll_status(bng_fill request);
    int unsigned value;
    longint unsigned limit = env.pvif.cycle + longint'(occasion_timeout);
    while (!request.started && env.pvif.cycle < limit) fw.status(value);
    repeat (4) fw.status(value);
  endtask

  task automatic expect_skips(bng_expect occ);
    longint unsigned skipped = {16'd0, occ.end_seen[BNG_END_W_SKIPPED_HI][15:0],
                                occ.end_seen[BNG_END_W_SKIPPED_LO]};
    if (!occ.ended) return;
    if (skipped == 0)
      bng_log::error($sformatf("%s: nothing was skipped, so the abandonment was not exercised",
                               occ.name()));
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run(string name);
    case (name)
      "single":          t_single();
      "multi":           t_multi();
      "none":            t_none();
      "rnti_slots":      t_rnti_slots();
      "dup_rnti":        t_dup_rnti();
      "merge_share":     t_merge_share();
      "invalid":         t_invalid();
      "saturated":       t_saturated();
      "payload_sizes":   t_payload_sizes();
      "big_e":           t_big_e();
      "rm_boundary":     t_rm_boundary();
      "random":          t_random();
      "stale_fill":      t_stale_fill();
      "abandon_idle":    t_abandon_idle();
      "all_invalid":     t_all_invalid();
      "abort_first":     t_abort_first();
      "rego_fill":       t_rego_fill();
      "new_mid_search":  t_new_mid_search();
      "go_go_go":        t_go_go_go();
      "small_ring":      t_small_ring();
      "ring_full":       t_ring_full();
      "axi_error":       t_axi_error();
      "reset_fill":      t_reset_fill();
      "reset_halt":      t_reset_halt(1'b0);
      "reset_decode":    t_reset_halt(1'b1);
      "reset_first":     t_reset_first();
      "short_fill":      t_short_fill();
      "fill_stall":      t_fill_stall();
      "reuse_rr_fill":   t_reuse_rr_fill();
      "go_full":         t_go_full();
      "cut_fill":        t_cut_fill();
      "overflow":        t_overflow();
      "no_marker":       t_no_marker();
      "registers":       t_registers();
      "latency":         t_latency();
      "latency_al16":    t_latency_al16();
      "latency_late":    t_latency_late();
      "latency_rr":      t_latency_rr();
      "two_cores":       t_two_cores();
      "merge_levels":    t_merge_levels();
      "new_both_busy":   t_new_both_busy();
      "ring_both":       t_ring_both();
      "reset_both_halt": t_reset_both(1'b1);
      "reset_both":      t_reset_both(1'b0);
      "neg_margin":      t_neg_margin();
      "abort_at_start":  t_abort_at_start();
      "first_beat_start": t_first_beat_start();
      "go_at_start":     t_go_at_start();
      "both_finish":     t_both_finish();
      default:           $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ==========================================================================
  // Occasions
  // ==========================================================================

  task automatic t_single();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();
    cfg.set_cand(0, 0, 3, 'b0001);
    cfg.set_cand(1, 8, 2, 'b0010);
    cfg.set_cand(2, 12, 1, 'b0001);
    cfg.set_cand(3, 14, 0, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 11);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 1);
    fw.check_counters();
  endtask

  task automatic t_multi();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg, 30);
    bng_expect occ;
    setup();
    cfg.set_rnti(1, 'h1234);
    cfg.set_rnti(2, 'hFFFE);
    cfg.set_cand(0, 0, 3, 'b0011);
    cfg.set_cand(1, 8, 3, 'b0100);
    cfg.set_cand(2, 16, 2, 'b0001);
    cfg.set_cand(3, 20, 2, 'b0010);
    cfg.set_cand(4, 24, 1, 'b0001);
    cfg.set_cand(5, 26, 1, 'b1000);
    cfg.set_cand(6, 28, 0, 'b0001);
    cfg.set_cand(7, 29, 0, 'b0001);
    cfg.set_cand(8, 30, 1, 'b0011);
    image.place_cand(cfg, 0, 1, RntiUe, 21);
    image.place_cand(cfg, 1, 2, 'h1234, 22, 3.0, 0);
    image.place_cand(cfg, 2, 0, 'hFFFE, 23);
    image.place_cand(cfg, 3, 1, RntiUe, 24, 2.0, 0);
    image.place_cand(cfg, 6, 0, 'h1234, 25);
    occasion(cfg, image, 1, occ);
    fw.check_counters();
  endtask

  task automatic t_none();
    bng_occ_cfg cfg = cfg_base(24);
    bng_image image = image_noise(cfg, 40);
    bng_expect occ;
    setup();
    for (int i = 0; i < 12; i++) cfg.set_cand(i, 2 * i, i % 3, 1 << (i % 4));
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 0);
    fw.check_counters();
  endtask

  task automatic t_rnti_slots();
    int values[NUM_RNTI] = '{'h0001, 'h4601, 'hBEEF, 'hFFFF};
    bng_occ_cfg cfg = cfg_base(24);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();
    for (int r = 0; r < NUM_RNTI; r++) begin
      cfg.set_rnti(r, values[r]);
      cfg.set_cand(r, 4 * r, 2, 'b0001);
      image.place_cand(cfg, r, 0, values[r], 30 + r);
    end
    cfg.set_cand(4, 16, 2, 'b0001);
    image.place_cand(cfg, 4, 0, 'h7777, 35);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, NUM_RNTI);

    // Same stream with slot 2 invalid
    cfg.set_rnti(2, values[2], 1'b0);
    occasion(cfg, image, 1, occ);
    expect_detections(occ, NUM_RNTI - 1);

    // No valid RNTI at all
    for (int r = 0; r < NUM_RNTI; r++) cfg.set_rnti(r, values[r], 1'b0);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 0);
    fw.check_counters();
  endtask

  task automatic t_dup_rnti();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();
    cfg.set_rnti(0, 'h2222, 1'b0);
    cfg.set_rnti(1, 'h1111);
    cfg.set_rnti(2, 'h2222);
    cfg.set_rnti(3, 'h2222);
    cfg.set_cand(0, 0, 3, 'b0010);
    cfg.set_cand(1, 8, 3, 'b0010);
    image.place_cand(cfg, 0, 1, 'h2222, 41);
    image.place_cand(cfg, 1, 1, 'h1111, 42);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 2);
  endtask

  task automatic t_merge_share();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();

    // Merged at AL 2
    cfg.set_cand(3, 4, 1, 'b0001);
    cfg.set_cand(7, 4, 1, 'b0001);
    cfg.set_cand(9, 4, 1, 'b0011);
    cfg.set_cand(40, 4, 1, 'b0001);
    cfg.set_cand(47, 4, 1, 'b0100);
    image.place_cand(cfg, 3, 0, RntiUe, 51);

    // Shared CCEs at AL 4, 8 and 2
    cfg.set_cand(10, 8, 2, 'b0010);
    cfg.set_cand(11, 8, 3, 'b0010);
    cfg.set_cand(12, 8, 1, 'b0010);
    cfg.set_cand(13, 10, 1, 'b0010);
    image.place_cand(cfg, 10, 1, RntiUe, 52);

    // Equal CCE and AL, different size masks
    cfg.set_cand(20, 20, 2, 'b1000);
    cfg.set_cand(21, 20, 2, 'b0100);
    image.place_cand(cfg, 20, 3, RntiUe, 53);
    occasion(cfg, image, 0, occ);
    fw.check_counters();
  endtask

  task automatic t_invalid();
    bng_occ_cfg cfg = cfg_base(20);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();
    cfg.set_cand(0, 16, 3, 'b0001);  // past N_CCE
    cfg.set_cand(1, 19, 1, 'b0001);  // last CCE past N_CCE
    cfg.set_cand(2, 0, 0, 'b1000);  // E = 108 < 164
    cfg.set_cand(3, 1, 0, 'b1001);  // one size valid, one too long
    cfg.set_cand(4, 4, 2, 'b0001);
    cfg.set_cand(5, 200, 4, 'b0000);  // unused
    cfg.set_cand(6, 12, 2, 'b0001);
    image.place_cand(cfg, 4, 0, RntiUe, 61);
    image.place_cand(cfg, 3, 0, RntiUe, 62);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 2);
  endtask

  task automatic t_saturated();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = new(cfg.n_cce * cfg.cce_llrs);
    bng_expect occ;
    setup();
    foreach (image.llr[i]) image.llr[i] = rng.chance(50) ? 8'sd127 : -8'sd128;
    cfg.set_cand(0, 0, 3, 'b0001);
    cfg.set_cand(1, 8, 2, 'b1000);
    cfg.set_cand(2, 12, 2, 'b0001);
    cfg.set_cand(3, 16, 4, 'b0010);
    image.place_cand(cfg, 0, 0, RntiUe, 71, 0.0, JobSaturated);
    image.place_cand(cfg, 1, 3, RntiUe, 72, 0.0, JobSaturated);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 2);
  endtask

  task automatic t_payload_sizes();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    setup();
    cfg.sizes = '{A_MIN, A_MAX, A_MIN + 1, A_MAX - 1};
    cfg.set_cand(0, 0, 0, 'b0001);  // A = 12, E = 108
    cfg.set_cand(1, 2, 1, 'b0010);  // A = 140, E = 216
    cfg.set_cand(2, 4, 4, 'b0010);  // A = 140, E = 1728
    cfg.set_cand(3, 20, 3, 'b0001);  // A = 12, E = 864
    cfg.set_cand(4, 28, 2, 'b0100);
    image.place_cand(cfg, 0, 0, RntiUe, 81);
    image.place_cand(cfg, 1, 1, RntiUe, 82);
    image.place_cand(cfg, 2, 1, RntiUe, 83, 1.0, 0);
    image.place_cand(cfg, 3, 0, RntiUe, 84, -2.0, 0);
    image.place_cand(cfg, 4, 2, RntiUe, 85);
    occasion(cfg, image, 0, occ);
    fw.check_counters();
  endtask

  // E above 2N: A = 12 and 40 at AL 16, 1,728 and 2,048 LLRs, N = 512
  task automatic t_big_e();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image;
    bng_expect occ;
    setup();
    cfg.sizes = '{12, 40, 100, 140};
    cfg.set_cand(0, 0, 4, 'b0001);
    cfg.set_cand(1, 16, 4, 'b0010);
    image = image_noise(cfg);
    image.place_cand(cfg, 0, 0, RntiUe, 91, -4.0, 0);
    image.place_cand(cfg, 1, 1, RntiUe, 92, -2.0, 0);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 2);

    cfg = cfg_base(32, 128);
    cfg.sizes = '{12, 40, 100, 140};
    cfg.set_cand(0, 0, 4, 'b0011);
    cfg.set_cand(1, 16, 4, 'b0100);
    image = image_noise(cfg);
    image.place_cand(cfg, 0, 1, RntiUe, 93, -3.0, 0);
    image.place_cand(cfg, 1, 2, RntiUe, 94, -1.0, 0);
    occasion(cfg, image, 1, occ);
  endtask

  // Puncturing needs 16K <= 7E: at E = 216, A = 70 punctures and A = 71
  // shortens, and at E = 108, A = 23 and A = 24.
  task automatic t_rm_boundary();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    int modes[NUM_SIZES] = '{ModePuncturing, ModeShortening, ModePuncturing, ModeShortening};
    setup();
    cfg.sizes = '{70, 71, 23, 24};
    cfg.set_cand(0, 0, 1, 'b0001);
    cfg.set_cand(1, 2, 1, 'b0010);
    cfg.set_cand(2, 4, 0, 'b0100);
    cfg.set_cand(3, 5, 0, 'b1000);
    for (int i = 0; i < 4; i++) begin
      chandle job = bng_dpi_job_empty(cfg.sizes[i], cfg.e(i));
      if (bng_dpi_job_mode(job) != modes[i])
        $fatal(1, "A = %0d at E = %0d is not the intended rate-matching mode", cfg.sizes[i], cfg.e(i));
      bng_dpi_job_free(job);
      image.place_cand(cfg, i, i, RntiUe, 100 + i);
    end
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 4);
  endtask

  task automatic t_random();
    setup();
    for (int round = 0; round < 4; round++) begin
      bng_occ_cfg cfg = cfg_base(rng.range(16, 40), 16 + 4 * rng.range(0, 28));
      bng_image image;
      bng_expect occ;
      int count = rng.range(4, 16);
      for (int r = 1; r < NUM_RNTI; r++) cfg.set_rnti(r, rng.range(1, 'hFFFF), rng.chance(50));
      for (int s = 0; s < NUM_SIZES; s++) cfg.sizes[s] = rng.range(A_MIN, A_MAX);
      for (int i = 0; i < count; i++) begin
        int al_log2 = rng.range(0, 4);
        int last = cfg.n_cce - (1 << al_log2);
        int first = (last >= 0 && rng.chance(85)) ? rng.range(0, last) : rng.range(0, cfg.n_cce - 1);
        cfg.set_cand(rng.range(0, NUM_CAND - 1), first, al_log2, rng.range(1, 15));
      end
      image = image_noise(cfg, rng.range(4, 60));
      for (int i = 0; i < NUM_CAND; i++) begin
        int s = rng.range(0, NUM_SIZES - 1);
        if (cfg.size_mask(i) == 0 || !rng.chance(40)) continue;
        if (cfg.first_cce(i) + (1 << cfg.al_log2(i)) > cfg.n_cce) continue;
        void'(image.place(cfg.first_cce(i) * cfg.cce_llrs, cfg.sizes[s], cfg.e(i),
                          rng.chance(70) ? RntiUe : rng.range(0, 'hFFFF), rng.range(1, 1 << 20),
                          rng.uniform(-1.0, 6.0), rng.chance(30) ? JobNoiseless : 0));
      end
      occasion(cfg, image, round % 2, occ);
    end
    fw.check_counters();
  endtask

  // ==========================================================================
  // Buffer ownership and abandonment
  // ==========================================================================

  // A GO written before its fill must search the new fill, never the
  // consumed one, and a reuse GO searches the old fill again.
  task automatic t_stale_fill();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image first = image_noise(cfg);
    bng_image second = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    int unsigned value;
    setup();
    cfg.set_cand(0, 0, 3, 'b0001);
    cfg.set_cand(1, 8, 3, 'b0001);
    first.place_cand(cfg, 0, 0, RntiUe, 111);
    second.place_cand(cfg, 1, 0, RntiUe, 112);

    occasion(cfg, first, 1, occ);
    expect_detections(occ, 1);

    fw.go(cfg, 1, second, fill_len(second), 1'b0, occ);
    env.cycles(200);
    fw.status(value);
    if ((value & BNG_STATUS_PENDING) == 0 || (value & BNG_STATUS_VALID1) != 0)
      bng_log::error($sformatf("GO before the fill: STATUS %08h, expected PENDING and buffer 1 not valid",
                               value));
    if (fw.expected.size() != 1 || fw.closed.size() != 1)
      bng_log::error("the GO before the fill closed an occasion on the consumed buffer");
    env.fill_wait(1, second, request);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);

    fw.go(cfg, 1, second, fill_len(second), 1'b1, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  task automatic t_abandon_idle();
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image first = image_noise(cfg);
    bng_image second = image_noise(cfg);
    bng_image third = image_noise(cfg);
    bng_expect old_occ;
    bng_expect occ;
    bng_fill request;
    setup();
    for (int i = 0; i < 8; i++) begin
      cfg.set_cand(i, 16 * i, 4, 'b0001);
      first.place_cand(cfg, i, 0, RntiUe, 120 + i);
    end
    second.place_cand(cfg, 1, 0, RntiUe, 130);
    third.place_cand(cfg, 0, 0, RntiUe, 131);

    env.fill_wait(1, second, request);
    fill_go(cfg, first, 0, old_occ);
    old_occ.exact = 1'b0;

    // A decode has finished and its successor has been loaded, so every
    // channel buffer holds a job, the others wait for a credit, and rate
    // recovery is idle
    wait_decodes(1, occasion_timeout);
    env.cycles(300);
    fw.go(cfg, 1, second, fill_len(second), 1'b0, occ);
    request = env.fill(0, third);
    env.wait_fill(request, 20000, "fill after an abandonment with rate recovery idle");
    fw.wait_closed(occasion_timeout);
    fw.go(cfg, 0, third, fill_len(third), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_skips(old_occ);
    expect_detections(occ, 1);
  endtask

  task automatic t_all_invalid();
    bng_occ_cfg cfg = cfg_base(8);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    setup();
    cfg.set_cand(0, 6, 2, 'b0001);
    cfg.set_cand(1, 0, 0, 'b1000);
    cfg.set_cand(2, 7, 1, 'b0011);
    occasion(cfg, image, 0, occ);
    if (occ.predicted_decodes() != 0) $fatal(1, "all_invalid has a valid job");

    cfg.set_cand(0, 0, 2, 'b0001);
    next.place_cand(cfg, 0, 0, RntiUe, 131);
    request = env.fill(0, next);
    env.wait_fill(request, 20000, "fill after an all-invalid occasion");
    fw.go(cfg, 0, next, fill_len(next), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
  endtask

  // ABORT of an occasion that has started but issued nothing, because the
  // decodes of the occasion it abandoned are still running
  task automatic t_abort_first();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_image last = image_noise(cfg);
    bng_expect old_occ;
    bng_expect occ;
    bng_fill request;
    longint unsigned skipped;
    int unsigned counts;
    setup();
    for (int i = 0; i < 8; i++) cfg.set_cand(i, 4 * i, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 141);
    next.place_cand(cfg, 1, 0, RntiUe, 142);
    last.place_cand(cfg, 2, 0, RntiUe, 143);

    fill_go(cfg, image, 0, old_occ);
    old_occ.exact = 1'b0;
    env.fill_wait(1, next, request);
    wait_decodes(1, occasion_timeout);
    cfg.write_to(apb);
    fw.go_only(cfg, 1, next, fill_len(next), 1'b0, occ);
    occ.exact = 1'b0;
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    fw.wait_closed(occasion_timeout);
    counts = occ.end_seen[BNG_END_W_COUNTS];
    skipped = {16'd0, occ.end_seen[BNG_END_W_SKIPPED_HI][15:0], occ.end_seen[BNG_END_W_SKIPPED_LO]};
    if ((counts & BNG_END_DECODES_MASK) != 0 || skipped != occ.used ||
        (counts & (BNG_END_ABORTED << BNG_END_FLAGS_SHIFT)) == 0)
      bng_log::error($sformatf("%s: ABORT before the first job left %08h, skipped %012h of %012h",
                               occ.name(), counts, skipped, occ.used));

    request = env.fill(1, last);
    env.wait_fill(request, 20000, "fill after ABORT before the first job");

    // ABORT cancels a GO waiting for its fill
    fw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
    apb.write(BNG_REG_CTRL, BNG_CTRL_ABORT);
    occ.cancel();
    fw.wait_closed(occasion_timeout);

    fw.go(cfg, 1, last, fill_len(last), 1'b1, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  // A reuse GO of the running buffer, then a fill into it. The fill must
  // wait until the new occasion has read the buffer.
  task automatic t_rego_fill();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect old_occ;
    bng_expect occ;
    bng_fill request;
    setup();
    for (int i = 0; i < 16; i++) cfg.set_cand(i, 2 * i, 1, 'b0011);
    image.place_cand(cfg, 0, 0, RntiUe, 151);
    image.place_cand(cfg, 15, 1, RntiUe, 152);
    next.place_cand(cfg, 7, 0, RntiUe, 153);

    fill_go(cfg, image, 0, old_occ);
    old_occ.exact = 1'b0;
    wait_decodes(2, occasion_timeout);
    fw.go(cfg, 0, image, fill_len(image), 1'b1, occ);
    request = env.fill(0, next);
    poll_status(request);
    fw.wait_closed(occasion_timeout);
    env.wait_fill(request, 20000, "fill after the reuse occasion");
    fw.go(cfg, 0, next, fill_len(next), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  task automatic t_new_mid_search();
    bng_occ_cfg cfg = cfg_base(40);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect old_occ;
    bng_expect occ;
    bng_fill request;
    setup();
    for (int i = 0; i < 20; i++) cfg.set_cand(i, 2 * i, 1, 'b0011);
    image.place_cand(cfg, 0, 0, RntiUe, 161);
    image.place_cand(cfg, 19, 1, RntiUe, 162);
    next.place_cand(cfg, 10, 1, RntiUe, 163);

    fill_go(cfg, image, 0, old_occ);
    old_occ.exact = 1'b0;
    env.fill_wait(1, next, request);
    wait_decodes(3, occasion_timeout);
    fw.go(cfg, 1, next, fill_len(next), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_skips(old_occ);
    expect_detections(occ, 1);
  endtask

  // Three GOs with decodes in flight, whose end records must come in GO order
  task automatic t_go_go_go();
    bng_occ_cfg cfg = cfg_base(40);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect first;
    bng_expect second;
    bng_expect third;
    bng_fill request;
    setup();
    for (int i = 0; i < 20; i++) cfg.set_cand(i, 2 * i, 1, 'b0011);
    for (int i = 0; i < 20; i += 3) image.place_cand(cfg, i, 0, RntiUe, 170 + i);
    next.place_cand(cfg, 4, 1, RntiUe, 191);

    fill_go(cfg, image, 0, first);
    first.exact = 1'b0;
    wait_decodes(2, occasion_timeout);
    fw.go(cfg, 1, next, fill_len(next), 1'b0, second);
    fw.go(cfg, 1, next, fill_len(next), 1'b0, third);
    second.cancel();
    env.fill_wait(1, next, request);
    fw.wait_closed(occasion_timeout);
    expect_detections(third, 1);
  endtask

  // ==========================================================================
  // Ring
  // ==========================================================================

  task automatic many_detections(int count, output bng_occ_cfg cfg, output bng_image image);
    cfg = cfg_base(count * 2 + 2);
    image = image_noise(cfg);
    for (int i = 0; i < count; i++) begin
      cfg.set_cand(i, 2 * i, 1, 'b0001);
      image.place_cand(cfg, i, 0, RntiUe, 200 + i);
    end
  endtask

  task automatic t_small_ring();
    bng_occ_cfg cfg;
    bng_image image;
    bng_expect occ;
    fw.identify();
    fw.setup_ring(RingBase + 'h1000, 4, 2, BNG_IRQ_OCC_DONE | BNG_IRQ_WATERMARK | BNG_IRQ_ERROR);
    fw.drain_limit = 1;
    many_detections(10, cfg, image);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 10);
    if (fw.watermark_irqs == 0) bng_log::error("the watermark interrupt never fired");
    many_detections(7, cfg, image);
    occasion(cfg, image, 1, occ);
    fw.check_counters();
  endtask

  task automatic t_ring_full();
    bng_occ_cfg cfg;
    bng_image image;
    bng_expect occ;
    int unsigned value;
    int unsigned wr;
    setup(3, 2);
    many_detections(8, cfg, image);
    fw.serve = 1'b0;
    fill_go(cfg, image, 0, occ);
    fw.wait_status(BNG_STATUS_RING_FULL, BNG_STATUS_RING_FULL, occasion_timeout, "ring full");
    apb.read(BNG_REG_RING_WR, wr);
    env.cycles(3000);
    apb.expect_read(BNG_REG_RING_WR, wr);
    fw.status(value);
    if ((value & BNG_STATUS_RING_FULL) == 0) bng_log::error("RING_FULL dropped while nothing was read");
    fw.serve = 1'b1;
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 8);
    fw.check_counters();
  endtask

  task automatic t_axi_error();
    bng_occ_cfg cfg;
    bng_image image;
    bng_expect occ;
    setup();
    env.memory.inject[1] = 2'b10;
    env.memory.inject[3] = 2'b11;
    many_detections(5, cfg, image);
    occasion(cfg, image, 0, occ);
    if (fw.error_irqs == 0) bng_log::error("no ERROR interrupt after SLVERR and DECERR");
    if (env.memory.errors_sent != 2) bng_log::error("error responses not sent as planned");
    fw.check_counters();
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  // With the source still sending, beats dropped after reset change
  // IRQ_STATUS, CNT_DROPPED and FILLING, so those are left out.
  task automatic check_reset_values(bit stream_active = 1'b0);
    apb.expect_read(BNG_REG_ID, BNG_ID_VALUE);
    apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS,
                    stream_active ? ~(BNG_STATUS_FILLING0 | BNG_STATUS_FILLING1) : '1);
    apb.expect_read(BNG_REG_CTRL, 0);
    if (!stream_active) apb.expect_read(BNG_REG_IRQ_STATUS, 0);
    apb.expect_read(BNG_REG_IRQ_ENABLE, 0);
    apb.expect_read(BNG_REG_OCCASION, 0);
    apb.expect_read(BNG_REG_CCE_LLRS, BNG_RESET_CCE_LLRS);
    apb.expect_read(BNG_REG_N_CCE, 0);
    apb.expect_read(BNG_REG_FILL_LEN0, 0);
    apb.expect_read(BNG_REG_FILL_LEN1, 0);
    apb.expect_read(BNG_REG_SIZE0, BNG_RESET_SIZE);
    apb.expect_read(BNG_REG_RNTI0, 0);
    apb.expect_read(BNG_REG_RING_BASE, 0);
    apb.expect_read(BNG_REG_RING_SIZE, 0);
    apb.expect_read(BNG_REG_RING_WR, 0);
    apb.expect_read(BNG_REG_RING_RD, 0);
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    if (!stream_active) apb.expect_read(BNG_REG_CNT_DROPPED, 0);
    apb.expect_read(BNG_REG_CAND0 + 4 * 47, 0);
  endtask

  task automatic t_reset_fill();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    int accepted_before;
    setup();
    cfg.set_cand(0, 0, 3, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 211);

    request = env.fill(0, image);
    request.gap_percent = 10;
    while (request.beats_accepted < 100) env.cycles(1);
    env.reset();
    accepted_before = request.beats_accepted;
    env.wait_reset_done();
    check_reset_values(1'b1);
    apb.write(BNG_REG_IRQ_ENABLE, BNG_IRQ_DROPPED);
    env.wait_fill(request, 40000, "source after reset");
    env.cycles(20);
    apb.expect_read(BNG_REG_CNT_DROPPED, request.beats_accepted - accepted_before);
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_VALID0 | BNG_STATUS_FILLING0 | BNG_STATUS_FILL_DONE0);
    apb.expect_read(BNG_REG_FILL_LEN0, 0);
    if (fw.dropped_irqs == 0) bng_log::error("no DROPPED interrupt for the beats after reset");

    setup();
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 1);
  endtask

  // Reset after HALT and AXI_IDLE, with records waiting (in_decode 0) or
  // with the first decodes running (in_decode 1)
  task automatic t_reset_halt(bit in_decode);
    bng_occ_cfg cfg;
    bng_image image;
    bng_expect occ;
    setup(4, 2);
    many_detections(12, cfg, image);
    fill_go(cfg, image, 0, occ);
    if (in_decode) begin
      env.cycles(400);
    end else begin
      fw.serve = 1'b0;
      fw.wait_status(BNG_STATUS_RING_FULL, BNG_STATUS_RING_FULL, occasion_timeout, "ring full");
      fw.serve = 1'b1;
      env.cycles(env.rng.range(0, 40));
    end
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT);
    fw.wait_status(BNG_STATUS_HALTED, BNG_STATUS_HALTED, 2000, "HALT");
    fw.stop_service();
    env.reset();
    env.wait_reset_done();
    fw.serve = 1'b1;
    check_reset_values();

    setup();
    many_detections(4, cfg, image);
    occasion(cfg, image, 1, occ);
    expect_detections(occ, 4);
  endtask

  // An access on every interface in the first cycle after reset
  task automatic t_reset_first();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    int unsigned value;
    cfg.set_cand(0, 4, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 221);

    env.reset();
    request = env.fill(0, image);
    request.gap_percent = 0;
    fork
      apb.read(BNG_REG_ID, value);
    join_none
    env.wait_reset_done();
    env.wait_fill(request, 20000, "fill from the first cycle after reset");
    apb.expect_read(BNG_REG_FILL_LEN0, fill_len(image));
    if (value != BNG_ID_VALUE) bng_log::error($sformatf("ID read across the reset: %08h", value));

    setup();
    fw.go(cfg, 0, image, fill_len(image), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  // ==========================================================================
  // Second review
  // ==========================================================================

  // A candidate past a short fill is invalid with SHORT_FILL, and the old
  // detection at that place must not come back.
  task automatic t_short_fill();
    bng_occ_cfg cfg = cfg_base(32);
    bng_image image = image_noise(cfg);
    bng_image short_image = new(10 * cfg.cce_llrs + 5);
    bng_expect occ;
    bng_fill request;
    setup();
    cfg.set_cand(0, 20, 2, 'b0001);
    cfg.set_cand(1, 0, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 231);
    image.place_cand(cfg, 1, 0, RntiUe, 232);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 2);

    short_image.noise(rng, 20);
    short_image.place_cand(cfg, 1, 0, RntiUe, 233);
    env.fill_wait(0, short_image, request);
    apb.expect_read(BNG_REG_FILL_LEN0, short_image.llr.size());
    fw.go(cfg, 0, short_image, short_image.llr.size(), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
    if ((occ.end_words[BNG_END_W_COUNTS] & (BNG_END_SHORT_FILL << BNG_END_FLAGS_SHIFT)) == 0)
      $fatal(1, "short_fill: the model does not flag the short fill");
  endtask

  // A fill for a valid, unsearched buffer waits for DISCARD or for the GO
  // that consumes the buffer.
  task automatic t_fill_stall();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image first = image_noise(cfg);
    bng_image second = image_noise(cfg);
    bng_image third = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    bng_fill waiting;
    int unsigned value;
    setup();
    cfg.set_cand(0, 0, 3, 'b0001);
    cfg.set_cand(1, 8, 3, 'b0001);
    first.place_cand(cfg, 0, 0, RntiUe, 241);
    second.place_cand(cfg, 1, 0, RntiUe, 242);
    third.place_cand(cfg, 0, 0, RntiUe, 243);

    env.fill_wait(1, first, request);
    waiting = env.fill(1, second);
    env.cycles(3000);
    if (waiting.started) bng_log::error("a fill started on a valid buffer that was never searched");
    fw.status(value);
    if ((value & BNG_STATUS_VALID1) == 0 || (value & BNG_STATUS_FILLING1) != 0)
      bng_log::error($sformatf("STATUS %08h with a fill waiting on valid buffer 1", value));
    apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
    env.wait_fill(waiting, 20000, "fill after DISCARD1");
    fw.go(cfg, 1, second, fill_len(second), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);

    env.fill_wait(1, first, request);
    waiting = env.fill(1, third);
    env.cycles(2000);
    if (waiting.started) bng_log::error("a fill started on a valid buffer that was never searched");
    fw.go(cfg, 1, first, fill_len(first), 1'b0, occ);
    env.wait_fill(waiting, occasion_timeout, "fill after the GO consumed the buffer");
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
    fw.go(cfg, 1, third, fill_len(third), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  // A reuse GO while an abandoned job of the same buffer is in rate
  // recovery, with a fill waiting for that buffer
  task automatic t_reuse_rr_fill();
    bng_occ_cfg cfg = cfg_base(64, 128);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect old_occ;
    bng_expect occ;
    bng_fill request;
    setup();
    cfg.sizes = '{40, 60, 100, 140};
    for (int i = 0; i < 4; i++) cfg.set_cand(i, 16 * i, 4, 'b0001);
    for (int i = 0; i < 4; i++) image.place_cand(cfg, i, 0, RntiUe, 251 + i, 0.0, 0);
    next.place_cand(cfg, 2, 0, RntiUe, 261);

    env.fill_wait(0, image, request);
    cfg.write_to(apb);
    fw.go_only(cfg, 0, image, fill_len(image), 1'b0, old_occ);
    old_occ.exact = 1'b0;
    request = env.fill(0, next);
    fw.go_only(cfg, 0, image, fill_len(image), 1'b1, occ);
    poll_status(request);
    fw.wait_closed(occasion_timeout);
    env.wait_fill(request, occasion_timeout, "fill after the reuse occasion");
    fw.go(cfg, 0, next, fill_len(next), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  // Four cancelled end records wait behind a stalled occasion, and the next
  // GO is refused
  task automatic t_go_full();
    bng_occ_cfg cfg;
    bng_image image;
    bng_image next;
    bng_expect blocked;
    bng_expect pending[$];
    bng_expect occ;
    bng_fill request;
    int unsigned value;
    setup(2, 1);
    many_detections(6, cfg, image);
    next = image_noise(cfg);
    next.place_cand(cfg, 3, 0, RntiUe, 271);

    fw.serve = 1'b0;
    fill_go(cfg, image, 0, blocked);
    blocked.exact = 1'b0;
    fw.wait_status(BNG_STATUS_RING_FULL, BNG_STATUS_RING_FULL, occasion_timeout, "ring full");
    for (int k = 0; k < 1 + END_QUEUE_DEPTH; k++) begin
      fw.status(value);
      if ((value & BNG_STATUS_GO_FULL) != 0)
        bng_log::error($sformatf("GO_FULL with %0d cancelled end records waiting", k == 0 ? 0 : k - 1));
      fw.go_only(cfg, 1, next, fill_len(next), 1'b0, occ);
      if (pending.size() > 0) pending[$].cancel();
      pending.push_back(occ);
    end
    fw.status(value);
    if ((value & BNG_STATUS_GO_FULL) == 0) bng_log::error($sformatf("GO_FULL clear, STATUS %08h", value));
    apb.write(BNG_REG_GO, 1, 1'b1);
    apb.expect_read(BNG_REG_OCCASION, fw.occasion);

    fw.serve = 1'b1;
    env.fill_wait(1, next, request);
    fw.wait_closed(occasion_timeout);
    expect_detections(pending[$], 1);
  endtask

  // A first beat inside an unfinished fill restarts at LLR 0
  task automatic t_cut_fill();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_image other = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    setup();
    cfg.set_cand(0, 0, 3, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 281);
    other.place_cand(cfg, 0, 0, RntiUe, 282);

    request = env.fill(0, other, FILL_CUT, 60);
    env.fill_wait(1, image, request);
    apb.expect_read(BNG_REG_CNT_ABANDONED, 1);
    apb.expect_read(BNG_REG_STATUS, BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1,
                    BNG_STATUS_VALID0 | BNG_STATUS_FILLING0 | BNG_STATUS_VALID1 | BNG_STATUS_FILL_DONE1);
    apb.expect_read(BNG_REG_FILL_LEN0, 0);
    fw.go(cfg, 1, image, fill_len(image), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);

    request = env.fill(0, image, FILL_CUT, 30);
    env.fill_wait(0, other, request);
    apb.expect_read(BNG_REG_CNT_ABANDONED, 2);
    fw.go(cfg, 0, other, fill_len(other), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 1);
  endtask

  task automatic t_overflow();
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image image = new(STORE_LLRS + 77);
    bng_expect occ;
    bng_fill request;
    setup();
    image.noise(rng, 20);
    cfg.set_cand(0, 120, 3, 'b0001);
    cfg.set_cand(1, 0, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 291);
    image.place_cand(cfg, 1, 0, RntiUe, 292);
    env.fill_wait(0, image, request);
    apb.expect_read(BNG_REG_FILL_LEN0, STORE_LLRS);
    fw.go(cfg, 0, image, STORE_LLRS, 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    if (fw.overflow_irqs == 0) bng_log::error("no OVERFLOW interrupt");
    expect_detections(occ, 2);
  endtask

  task automatic t_no_marker();
    bng_occ_cfg cfg = cfg_base(8);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    bng_fill request;
    setup();
    request = env.fill(1, image, FILL_NO_MARKER);
    env.wait_fill(request, 20000, "unmarked beats");
    env.cycles(10);
    apb.expect_read(BNG_REG_CNT_DROPPED, request.beats());
    apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_VALID1 | BNG_STATUS_FILLING1 | BNG_STATUS_FILL_DONE1);
    if (fw.dropped_irqs == 0) bng_log::error("no DROPPED interrupt");
    cfg.set_cand(0, 0, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 301);
    occasion(cfg, image, 1, occ);
    expect_detections(occ, 1);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Every refused access keeps the register, and the RING_BASE write is
  // refused while HALT keeps records in the result path
  task automatic t_registers();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    int unsigned value;
    setup(8, 0);

    // Unmapped and read-only
    apb.write('h0F0, 1, 1'b1);
    apb.read('h0F0, value, 1'b1);
    apb.write('h1C0, 1, 1'b1);
    apb.write(BNG_REG_ID, 0, 1'b1);
    apb.write(BNG_REG_STATUS, 0, 1'b1);
    apb.write(BNG_REG_OCCASION, 5, 1'b1);
    apb.write(BNG_REG_FILL_LEN0, 5, 1'b1);
    apb.write(BNG_REG_RING_WR, 5, 1'b1);
    apb.expect_read(BNG_REG_ID, BNG_ID_VALUE);
    apb.expect_read(BNG_REG_OCCASION, 0);
    apb.expect_read(BNG_REG_GO, 0);

    // Out-of-range values
    apb.write(BNG_REG_CCE_LLRS, 100);
    apb.write(BNG_REG_CCE_LLRS, 12, 1'b1);
    apb.write(BNG_REG_CCE_LLRS, 132, 1'b1);
    apb.write(BNG_REG_CCE_LLRS, 102, 1'b1);
    apb.expect_read(BNG_REG_CCE_LLRS, 100);
    apb.write(BNG_REG_N_CCE, 135);
    apb.write(BNG_REG_N_CCE, 136, 1'b1);
    apb.expect_read(BNG_REG_N_CCE, 135);
    apb.write(BNG_REG_SIZE0 + 4, 11, 1'b1);
    apb.write(BNG_REG_SIZE0 + 4, 141, 1'b1);
    apb.expect_read(BNG_REG_SIZE0 + 4, BNG_RESET_SIZE);
    apb.write(BNG_REG_CAND0 + 4 * 7, 'h1305);
    apb.write(BNG_REG_CAND0 + 4 * 7, 'h1505, 1'b1);
    apb.expect_read(BNG_REG_CAND0 + 4 * 7, 'h1305);
    apb.write(BNG_REG_RING_RD, 8, 1'b1);
    apb.expect_read(BNG_REG_RING_RD, 0);

    // Reserved bits
    apb.write(BNG_REG_RNTI0 + 4, 'h7FFF_1234);
    apb.expect_read(BNG_REG_RNTI0 + 4, 'h0000_1234);

    // Scan registers in the ue build
    apb.write(BNG_REG_SCAN_AL_MASK, 1, 1'b1);
    apb.read(BNG_REG_SCAN_THRESHOLD, value, 1'b1);

    // RING_BASE and RING_SIZE while records wait behind HALT
    cfg.set_cand(0, 0, 2, 'b0001);
    cfg.set_cand(1, 8, 2, 'b0001);
    image.place_cand(cfg, 0, 0, RntiUe, 311);
    image.place_cand(cfg, 1, 0, RntiUe, 312);
    apb.write(BNG_REG_CTRL, BNG_CTRL_HALT);
    fill_go(cfg, image, 0, occ);
    wait_decodes(2, occasion_timeout);
    env.cycles(100);
    apb.write(BNG_REG_RING_BASE, RingBase + 'h4000, 1'b1);
    apb.write(BNG_REG_RING_SIZE, 4, 1'b1);
    apb.expect_read(BNG_REG_RING_BASE, RingBase);
    apb.expect_read(BNG_REG_RING_SIZE, 8);
    apb.expect_read(BNG_REG_RING_WR, 0);
    apb.write(BNG_REG_CTRL, 0);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 2);

    // Counters clear on any write
    fw.check_counters();
    apb.write(BNG_REG_CNT_DECODES, 'h55);
    apb.write(BNG_REG_CNT_DETECTIONS, 0);
    apb.expect_read(BNG_REG_CNT_DECODES, 0);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, 0);
  endtask

  // ==========================================================================
  // Two cores
  // ==========================================================================

  task automatic expect_both_cores(bng_expect occ);
    if (fw.cores != 2)
      bng_log::error($sformatf("%s: two-core test on a build with %0d cores", occ.name(), fw.cores));
    else if (occ.core_detections[0] == 0 || occ.core_detections[1] == 0)
      bng_log::error($sformatf("%s: detections from core 0 and core 1: %0d and %0d", occ.name(),
                               occ.core_detections[0], occ.core_detections[1]));
  endtask

  // Codewords at every AL, so each core reports from its own end of the order
  task automatic t_two_cores();
    bng_occ_cfg cfg = cfg_base(64);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    int first[10] = '{0, 16, 32, 40, 48, 52, 56, 58, 60, 61};
    setup();
    for (int i = 0; i < 10; i++) begin
      int size_index = i % NUM_SIZES;
      int al_log2 = 4 - i / 2;
      if (al_log2 == 0) size_index = 0;
      cfg.set_cand(i, first[i], al_log2, 1 << size_index);
      image.place_cand(cfg, i, size_index, RntiUe, 700 + i, 3.0, i % 3 == 0 ? JobNoiseless : 0);
    end
    occasion(cfg, image, 0, occ);
    expect_both_cores(occ);
    fw.check_counters();

    // Both ends of one AL
    many_detections(12, cfg, image);
    occasion(cfg, image, 1, occ);
    expect_detections(occ, 12);
    expect_both_cores(occ);
  endtask

  // Merged groups at every AL, and candidates that share CCEs at two ALs.
  // Core 1 meets a merged job at its highest candidate and must still report
  // the lowest one with the whole mask.
  task automatic t_merge_levels();
    bng_occ_cfg cfg = cfg_base(64);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    bit merged_on_core1 = 1'b0;
    setup();
    cfg.set_cand(0, 0, 4, 'b0001);
    cfg.set_cand(5, 0, 4, 'b0001);
    cfg.set_cand(9, 0, 4, 'b0011);
    image.place_cand(cfg, 0, 0, RntiUe, 711);

    cfg.set_cand(1, 16, 3, 'b0010);
    cfg.set_cand(12, 16, 3, 'b0010);
    cfg.set_cand(30, 16, 3, 'b0010);
    cfg.set_cand(3, 16, 2, 'b0010);
    cfg.set_cand(33, 20, 2, 'b0010);
    image.place_cand(cfg, 1, 1, RntiUe, 712);

    cfg.set_cand(2, 24, 2, 'b0100);
    cfg.set_cand(20, 24, 2, 'b0100);
    cfg.set_cand(21, 24, 1, 'b0100);
    image.place_cand(cfg, 2, 2, RntiUe, 713);

    cfg.set_cand(4, 32, 1, 'b0001);
    cfg.set_cand(40, 32, 1, 'b0001);
    cfg.set_cand(47, 32, 1, 'b0001);
    image.place_cand(cfg, 4, 0, RntiUe, 714);

    cfg.set_cand(6, 40, 0, 'b0001);
    cfg.set_cand(41, 40, 0, 'b0001);
    cfg.set_cand(7, 41, 0, 'b0001);
    cfg.set_cand(46, 41, 0, 'b0001);
    cfg.set_cand(45, 41, 0, 'b0001);
    image.place_cand(cfg, 6, 0, RntiUe, 715);
    image.place_cand(cfg, 7, 0, RntiUe, 716);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 6);
    expect_both_cores(occ);
    foreach (occ.seen_job[k])
      if (occ.seen_core[k] == 1 && $countones(occ.merged[occ.seen_job[k]]) > 1) merged_on_core1 = 1'b1;
    if (!merged_on_core1) bng_log::error("no merged detection came from core 1");
    fw.check_counters();
  endtask

  // A new occasion while both cores decode, then a GO that waits for a fill
  // and a reuse GO that cancels it while both cores decode the new one. The
  // end records must follow the last detections from either core, in GO
  // order, and the skipped lists must hold exactly the jobs between the two
  // cores' walks.
  task automatic t_new_both_busy();
    bng_occ_cfg cfg = cfg_base(40);
    bng_image image = image_noise(cfg);
    bng_image next = image_noise(cfg);
    bng_expect first;
    bng_expect second;
    bng_expect third;
    bng_expect fourth;
    bng_fill request;
    int unsigned base;
    setup();
    for (int i = 0; i < 20; i++) cfg.set_cand(i, 2 * i, 1, 'b0011);
    for (int i = 0; i < 20; i += 3) image.place_cand(cfg, i, i % 2, RntiUe, 720 + i);
    for (int i = 1; i < 20; i += 4) next.place_cand(cfg, i, i % 2, RntiUe, 740 + i);
    next.place_cand(cfg, 19, 1, RntiUe, 760);

    env.fill_wait(1, next, request);
    fill_go(cfg, image, 0, first);
    first.exact = 1'b0;
    wait_decodes(4, occasion_timeout);
    fw.go(cfg, 1, next, fill_len(next), 1'b0, second);
    second.exact = 1'b0;
    while (!first.ended) env.cycles(10);
    apb.read(BNG_REG_CNT_DECODES, base);
    wait_decodes(base + 4, occasion_timeout);
    fw.go(cfg, 1, next, fill_len(next), 1'b0, third);
    fw.go_only(cfg, 0, image, fill_len(image), 1'b1, fourth);
    third.cancel();
    fw.wait_closed(occasion_timeout);
    expect_skips(first);
    expect_skips(second);
    if (first.detections_seen + second.detections_seen == 0)
      bng_log::error("no detection before either abandonment");
    expect_detections(fourth, 7);
    expect_both_cores(fourth);
  endtask

  // The ring fills with detections from both cores and stays full while
  // firmware reads nothing: RING_WR and the decode count stand still, so
  // both cores have stopped, and every record arrives once firmware drains.
  task automatic t_ring_both();
    bng_occ_cfg cfg;
    bng_image image;
    bng_expect occ;
    int unsigned wr;
    int unsigned decodes;
    int unsigned value;
    setup(3, 2);
    many_detections(40, cfg, image);
    fw.serve = 1'b0;
    fill_go(cfg, image, 0, occ);
    fw.wait_status(BNG_STATUS_RING_FULL, BNG_STATUS_RING_FULL, occasion_timeout, "ring full");
    env.cycles(3000);
    apb.read(BNG_REG_RING_WR, wr);
    apb.read(BNG_REG_CNT_DECODES, decodes);
    env.cycles(3000);
    apb.expect_read(BNG_REG_RING_WR, wr);
    apb.expect_read(BNG_REG_CNT_DECODES, decodes);
    fw.status(value);
    if ((value & BNG_STATUS_RING_FULL) == 0) bng_log::error("RING_FULL dropped while nothing was read");
    if (decodes >= 40) bng_log::error("every decode ran past a full ring");
    fw.serve = 1'b1;
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 40);
    expect_both_cores(occ);
    fw.check_counters();
  endtask

  // Reset while both cores decode and records wait. With halt set, HALT and
  // AXI_IDLE come first and the block is reset alone while the source is in
  // mid-fill, otherwise the interconnect is reset with it in mid-burst. In
  // the first cycle after the reset an APB read is started, and a new fill
  // too unless the old one is still arriving.
  task automatic t_reset_both(bit halt);
    bng_occ_cfg cfg;
    bng_image image;
    bng_image after;
    bng_expect occ;
    bng_fill request;
    bng_fill old_fill;
    int accepted_before;
    int unsigned value;
    setup(4, 2);
    many_detections(16, cfg, image);
    after = image_noise(cfg);
    for (int i = 0; i < 16; i += 3) after.place_cand(cfg, i, 0, RntiUe, 780 + i);
    fill_go(cfg, image, 0, occ);
    wait_decodes(3, occasion_timeout);
    if (halt) begin
      old_fill = env.fill(1, image_noise(cfg));
      old_fill.gap_percent = 60;
      while (old_fill.beats_accepted < 20) env.cycles(1);
      apb.write(BNG_REG_CTRL, BNG_CTRL_HALT);
      fw.wait_status(BNG_STATUS_HALTED, BNG_STATUS_HALTED, 2000, "HALT");
    end else begin
      while (!(env.avif.awvalid || env.avif.wvalid)) env.cycles(1);
      env.cycles(env.rng.range(0, 2));
    end
    fw.stop_service();
    env.reset(4, !halt);
    accepted_before = halt ? old_fill.beats_accepted : 0;

    if (env.rif.rst_n !== 1'b1) @(posedge env.rif.rst_n);
    if (!halt) begin
      request = env.fill(0, after);
      request.gap_percent = 0;
      env.memory.aw_ready_percent = 100;
      env.memory.w_ready_percent = 100;
    end
    apb.read(BNG_REG_ID, value);
    if (value != BNG_ID_VALUE)
      bng_log::error($sformatf("ID read from the first cycle after reset: %08h", value));
    env.wait_reset_done();
    fw.serve = 1'b1;

    if (halt) begin
      env.wait_fill(old_fill, 40000, "source after reset");
      env.cycles(20);
      check_reset_values(1'b1);
      apb.expect_read(BNG_REG_CNT_DROPPED, old_fill.beats_accepted - accepted_before);
      env.fill_wait(0, after, request);
    end else begin
      env.wait_fill(request, 20000, "fill from the first cycle after reset");
      apb.expect_read(BNG_REG_STATUS, BNG_RESET_STATUS | BNG_STATUS_VALID0,
                      BNG_STATUS_BUSY | BNG_STATUS_PENDING | BNG_STATUS_VALID0 | BNG_STATUS_VALID1 |
                          BNG_STATUS_OWNED0 | BNG_STATUS_OWNED1 | BNG_STATUS_AXI_IDLE | BNG_STATUS_RING_FULL);
      apb.expect_read(BNG_REG_OCCASION, 0);
      apb.expect_read(BNG_REG_RING_WR, 0);
      apb.expect_read(BNG_REG_CNT_DECODES, 0);
    end
    apb.expect_read(BNG_REG_FILL_LEN0, fill_len(after));

    setup();
    fw.go(cfg, 0, after, fill_len(after), 1'b0, occ);
    fw.wait_closed(occasion_timeout);
    expect_detections(occ, 6);
    expect_both_cores(occ);
  endtask

  // ==========================================================================
  // Latency
  // ==========================================================================

  // The figure runs from the cycle the GO write completes to the cycle the
  // write response of the end record is taken, which is the last record. A
  // figure above RequiredLatency is an error.
  task automatic report_latency(string what, bng_expect occ);
    int unsigned counts = occ.end_seen[BNG_END_W_COUNTS];
    int decodes = (counts & BNG_END_DECODES_MASK) >> BNG_END_DECODES_SHIFT;
    int early = (counts & BNG_END_EARLY_MASK) >> BNG_END_EARLY_SHIFT;
    longint cycles;
    string verdict;

    if (!occ.ended || !env.memory.response_time.exists(occ.end_addr)) begin
      bng_log::error($sformatf("LATENCY %s: no write response seen for the end record", what));
      return;
    end
    cycles = longint'((env.memory.response_time[occ.end_addr] - occ.go_time) / env.period);
    verdict = cycles <= longint'(RequiredLatency) ? "MET" : "MISS";
    $display("LATENCY %s: %0d decodes (%0d ended early) on %0d cores, GO to the last write response %0d cycles, requirement %0d: %s",
             what, decodes, early, fw.cores, cycles, RequiredLatency, verdict);
    if (cycles > longint'(RequiredLatency))
      bng_log::error($sformatf("LATENCY %s: %0d cycles from GO to the last write response, above the required %0d",
                               what, cycles, RequiredLatency));
  endtask

  task automatic latency_setup();
    fw.identify();
    fw.setup_ring(RingBase, 64, 0, BNG_IRQ_OCC_DONE);
  endtask

  task automatic latency_run(string what, bng_occ_cfg cfg, bng_image image, int buffer);
    bng_expect occ;
    bng_fill request;
    env.fill_wait(buffer, image, request);
    cfg.write_to(apb);
    fw.go_only(cfg, buffer, image, fill_len(image), 1'b0, occ);
    if (occ.predicted_decodes() != 48 || occ.predicted_detections() != 0)
      bng_log::error($sformatf("LATENCY %s: the model predicts %0d decodes and %0d detections, not 48 failing decodes",
                               what, occ.predicted_decodes(), occ.predicted_detections()));
    fw.wait_closed(occasion_timeout);
    report_latency(what, occ);
  endtask

  // A late codeword is correct except for the CRC bit decided last. The model
  // must find that the same codeword without the inverted bit is detected
  // after exactly as many selection rounds as the late one fails, so no decode
  // of a candidate marked late can end before its last leaf. No decode of the
  // occasion may be detected. Returns 0, and the figure is not measured, when
  // that does not hold.
  function bit confirm_late(string what, bng_occ_cfg cfg, bng_image image, bng_image clean,
                            bit late[NUM_CAND]);
    bng_expect late_occ = new(0, 0, cfg, image, fill_len(image), 0);
    bng_expect clean_occ = new(0, 0, cfg, clean, fill_len(clean), 0);
    int checked = 0;
    int wrong = 0;

    late_occ.predict();
    clean_occ.predict();
    for (int j = 0; j < late_occ.jobs; j++) begin
      bit last_leaf;
      if (late_occ.invalid[j] != 0) continue;
      last_leaf = !late_occ.detected[j] && clean_occ.detected[j] && late_occ.rounds[j] == clean_occ.rounds[j];
      if (late[late_occ.cand[j]]) checked++;
      if (late_occ.detected[j] || (late[late_occ.cand[j]] && !last_leaf)) begin
        if (wrong == 0)
          bng_log::note($sformatf("candidate %0d size %0d, late %0d: detected %0d after %0d rounds, clean %0d after %0d",
                                  late_occ.cand[j], late_occ.size[j], late[late_occ.cand[j]], late_occ.detected[j],
                                  late_occ.rounds[j], clean_occ.detected[j], clean_occ.rounds[j]));
        wrong++;
      end
    end

    if (checked == 0)
      bng_log::error($sformatf("LATENCY %s: not measured, no decode carries a late codeword", what));
    else if (wrong != 0)
      bng_log::error($sformatf("LATENCY %s: not measured, %0d of %0d decodes are detected or do not fail at their last leaf in the model",
                               what, wrong, late_occ.predicted_decodes()));
    return checked != 0 && wrong == 0;
  endfunction

  // Late codewords for the candidates in cands, every decode checked
  function bit place_late(string what, bng_occ_cfg cfg, bng_image image, int cands[$], int seed);
    bng_image clean = new(image.llr.size());
    bit late[NUM_CAND] = '{default: 1'b1};
    clean.llr = image.llr;
    foreach (cands[k]) begin
      image.place_cand(cfg, cands[k], 0, RntiUe, seed + k, 0.0, JobNoiseless | JobLateCrc);
      clean.place_cand(cfg, cands[k], 0, RntiUe, seed + k, 0.0, JobNoiseless);
    end
    return confirm_late(what, cfg, image, clean, late);
  endfunction

  // 48 N = 512 decodes of noise at A = 140, so most end early: AL 4
  // candidates at 128 LLRs per CCE (E = 512) two CCEs apart
  task automatic latency_noise();
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image image = image_noise(cfg, 40);
    cfg.sizes = '{140, 100, 60, 40};
    for (int i = 0; i < 48; i++) cfg.set_cand(i, 2 * i, 2, 'b0001);
    latency_run("noise, 48 x N=512, A=140", cfg, image, 0);
  endtask

  // 48 N = 512 decodes that fail only at their last leaf. A CORESET of 128
  // CCEs holds 32 AL 4 candidates at E = 512, so SIZE0 and SIZE1 both hold A
  // and 16 candidates are decoded once for each.
  task automatic latency_late(int a, int buffer);
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image image = image_noise(cfg, 40);
    int cands[$];
    string what;
    cfg.sizes = '{a, a, 60, 40};
    for (int i = 0; i < 32; i++) begin
      cfg.set_cand(i, 4 * i, 2, i < 16 ? 'b0011 : 'b0001);
      cands.push_back(i);
    end
    what = $sformatf("late CRC failure, 48 x N=512, A=%0d", a);
    if (place_late(what, cfg, image, cands, 400 + a)) latency_run(what, cfg, image, buffer);
  endtask

  // 32 AL 16 decodes at E = 2,048 and 16 AL 4 decodes at E = 512, all
  // failing at the last leaf. An AL 4 window at 512 LLRs into an AL 16
  // candidate holds one whole repetition of its codeword.
  task automatic latency_al16();
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image image = image_noise(cfg, 40);
    int cands[$];
    string what;
    cfg.sizes = '{140, 140, 140, 140};
    for (int i = 0; i < 8; i++) begin
      cfg.set_cand(i, 16 * i, 4, 'b1111);
      cfg.set_cand(8 + 2 * i, 16 * i + 4, 2, 'b0001);
      cfg.set_cand(9 + 2 * i, 16 * i + 8, 2, 'b0001);
      cands.push_back(i);
    end
    what = "AL 16 at E=2048, 32 + 16 AL 4, late CRC failure, A=140";
    if (place_late(what, cfg, image, cands, 600)) latency_run(what, cfg, image, 1);
  endtask

  // 48 distinct AL 16 decodes at E = 2,048, bound by rate recovery. At E = 4N
  // a codeword repeats every 512 LLRs (4 CCEs), so one late codeword repeated
  // over the whole CORESET is read whole by the 29 candidates whose first CCE
  // is a multiple of 4. The other 19 read it rotated by 2 CCEs, which is no
  // codeword. Core 0 issues from candidate 0 upwards and core 1 from 47
  // downwards, so the last jobs of the two cores are adjacent candidates. The
  // rotated candidates take both ends of the order (0 to 9 and 39 to 47), so
  // both last jobs are late ones whenever core 0 issues at least 11 jobs and
  // core 1 at least 10.
  task automatic latency_rr(int buffer);
    bng_occ_cfg cfg = cfg_base(128, 128);
    bng_image image = new(cfg.n_cce * cfg.cce_llrs);
    bng_image clean = new(image.llr.size());
    bit late[NUM_CAND];
    int rotated = 0;
    int period;
    string what = "rate recovery bound, 48 x AL 16 at E=2048, late CRC failure, A=140";

    cfg.sizes = '{140, 140, 140, 140};
    for (int i = 0; i < NUM_CAND; i++) begin
      late[i] = i >= 10 && i < 39;
      if (late[i]) begin
        cfg.set_cand(i, 4 * (i - 10), 4, 'b0001);
      end else begin
        cfg.set_cand(i, 4 * rotated + 2, 4, 'b0001);
        rotated++;
      end
    end

    // Candidate 10 starts at CCE 0, and its codeword is copied on to the end
    image.place_cand(cfg, 10, 0, RntiUe, 700, 0.0, JobNoiseless | JobLateCrc);
    clean.place_cand(cfg, 10, 0, RntiUe, 700, 0.0, JobNoiseless);
    period = cfg.e(10);
    for (int k = period; k < image.llr.size(); k++) begin
      image.llr[k] = image.llr[k - period];
      clean.llr[k] = clean.llr[k - period];
    end

    if (confirm_late(what, cfg, image, clean, late)) latency_run(what, cfg, image, buffer);
  endtask

  task automatic t_latency();
    latency_setup();
    latency_noise();
    latency_late(140, 1);
    latency_late(100, 0);
    latency_al16();
    latency_rr(0);
  endtask

  task automatic t_latency_late();
    latency_setup();
    latency_late(140, 1);
    latency_late(100, 0);
  endtask

  task automatic t_latency_al16();
    latency_setup();
    latency_al16();
  endtask

  task automatic t_latency_rr();
    latency_setup();
    latency_rr(0);
  endtask

  // ==========================================================================
  // Negative margin
  // ==========================================================================

  // Codewords at low Es/N0 whose chosen path ends above a flagged path at the
  // final choice. Each is frame 0 of its seed, which is the DPI job of that
  // seed, and was found with the model, the first for example by
  //   bng_model encode --payload 40 --e 216 --rnti 0x4601 --snr -2 --frames 1 --seed 19 -o v.bin
  //   bng_model decode --list 8 --fixed --dump d.txt v.bin
  // which reports it detected and correct with margin -14. The others are
  // A = 140, E = 432 at -1 dB, seed 40 (margin -34), and A = 12, E = 108 at
  // -3 dB, seed 7 (margin -10).
  task automatic t_neg_margin();
    bng_occ_cfg cfg = cfg_base(16);
    bng_image image = image_noise(cfg);
    bng_expect occ;
    int seeds[3] = '{19, 40, 7};
    real snr_db[3] = '{-2.0, -1.0, -3.0};
    setup();
    cfg.sizes = '{40, 140, 12, 100};
    cfg.set_cand(0, 0, 1, 'b0001);
    cfg.set_cand(1, 4, 2, 'b0010);
    cfg.set_cand(2, 8, 0, 'b0100);
    cfg.set_cand(3, 10, 1, 'b0001);
    cfg.set_cand(4, 12, 2, 'b1001);
    for (int i = 0; i < 3; i++) image.place_cand(cfg, i, i, RntiUe, seeds[i], snr_db[i], 0);
    occasion(cfg, image, 0, occ);
    expect_detections(occ, 3);
    for (int i = 0; i < 3; i++) check_negative_margin(occ, i, i, seeds[i], snr_db[i]);
    fw.check_counters();
  endtask

  // The record the firmware compared with the model must carry a negative
  // margin, the RNTI under test and the payload the job was encoded from
  function void check_negative_margin(bng_expect occ, int cand_index, int size_index, int seed,
                                      real snr_db);
    chandle job = bng_dpi_job_new(occ.cfg.sizes[size_index], occ.cfg.e(cand_index), RntiUe, seed, snr_db, 0);
    int match = -1;
    record_t record;
    shortint margin;
    int wrong_bits = 0;

    foreach (occ.cand[j]) if (occ.cand[j] == cand_index && occ.size[j] == size_index) match = j;
    if (match < 0 || !occ.detected[match] || !occ.seen[match]) begin
      bng_log::error($sformatf("%s: candidate %0d size %0d not detected and reported", occ.name(), cand_index,
                               size_index));
      bng_dpi_job_free(job);
      return;
    end
    record = occ.words[match];
    margin = shortint'((record[BNG_DET_W_RNTI] & BNG_DET_MARGIN_MASK) >> BNG_DET_MARGIN_SHIFT);
    for (int i = 0; i < occ.cfg.sizes[size_index]; i++)
      if (int'(record[BNG_DET_W_PAYLOAD+i/32][i%32]) != bng_dpi_job_payload_bit(job, i)) wrong_bits++;
    bng_dpi_job_free(job);

    if (margin >= 0)
      bng_log::error($sformatf("%s: candidate %0d size %0d reported with margin %0d, not negative", occ.name(),
                               cand_index, size_index, margin));
    if ((record[BNG_DET_W_RNTI] & BNG_DET_RNTI_MASK) != RntiUe)
      bng_log::error($sformatf("%s: candidate %0d size %0d reported with RNTI %04h", occ.name(), cand_index,
                               size_index, record[BNG_DET_W_RNTI] & BNG_DET_RNTI_MASK));
    if (wrong_bits != 0)
      bng_log::error($sformatf("%s: candidate %0d size %0d payload differs from the encoded one in %0d bits",
                               occ.name(), cand_index, size_index, wrong_bits));
    bng_log::note($sformatf("%s: candidate %0d size %0d detected with margin %0d", occ.name(), cand_index,
                            size_index, margin));
  endfunction

  // ==========================================================================
  // Timed accesses
  // ==========================================================================

  // Cycles are counted by the APB interface and read after a falling edge.
  // An access phase or a beat numbered c completes at the rising edge that
  // ends cycle c.
  task automatic timed_write(int unsigned addr, int unsigned data, longint unsigned access);
    virtual bng_apb_if pvif = env.pvif;
    apb.lock.get();
    @(negedge pvif.clk_i);
    if (pvif.cycle >= access)
      bng_log::error($sformatf("APB write wanted in cycle %0d, which has passed (cycle %0d)", access, pvif.cycle));
    while (pvif.cycle + 1 < access) @(negedge pvif.clk_i);
    pvif.psel = 1'b1;
    pvif.penable = 1'b0;
    pvif.pwrite = 1'b1;
    pvif.paddr = 12'(addr);
    pvif.pwdata = data;
    pvif.pstrb = 4'hF;
    pvif.pprot = 3'd0;
    @(negedge pvif.clk_i);
    pvif.penable = 1'b1;
    #(SettlePs);
    if (pvif.pready !== 1'b1 || pvif.pslverr !== 1'b0)
      bng_log::error($sformatf("APB write %03h <= %08h in cycle %0d: PREADY %b PSLVERR %b", addr, data, access,
                               pvif.pready, pvif.pslverr));
    @(negedge pvif.clk_i);
    apb.idle();
    apb.lock.put();
  endtask

  // Every beat of a fill back to back, the first offered in cycle offer.
  // Gives the cycles in which the first and the last beat were taken.
  task automatic timed_fill(int buffer, bng_image image, longint unsigned offer,
                            output longint unsigned first_taken, output longint unsigned last_taken);
    virtual bng_stream_if svif = env.svif;
    int beats = (image.llr.size() + 7) / 8;
    if (!env.source.idle()) $fatal(1, "timed fill while the stream source is busy");
    @(negedge svif.clk_i);
    if (env.pvif.cycle > offer)
      bng_log::error($sformatf("first beat wanted in cycle %0d, which has passed (cycle %0d)", offer,
                               env.pvif.cycle));
    while (env.pvif.cycle < offer) @(negedge svif.clk_i);

    for (int b = 0; b < beats; b++) begin
      int remaining = image.llr.size() - 8 * b;
      bit last = b == beats - 1;
      if (b > 0) @(negedge svif.clk_i);
      svif.tvalid = 1'b1;
      for (int j = 0; j < 8; j++)
        svif.tdata[8*j+:8] = (8 * b + j < image.llr.size()) ? image.llr[8*b+j] : 8'(rng.next32());
      svif.tkeep = last ? 8'((1 << (remaining > 8 ? 8 : remaining)) - 1) : 8'hFF;
      svif.tlast = last;
      svif.tuser = {b == 0 ? 1'(buffer) : 1'(rng.next32()), b == 0};
      forever begin
        #(SettlePs);
        if (svif.tready === 1'b1) break;
        @(negedge svif.clk_i);
      end
      if (b == 0) first_taken = env.pvif.cycle;
      last_taken = env.pvif.cycle;
    end

    @(negedge svif.clk_i);
    svif.tvalid = 1'b0;
  endtask

  function int end_flags(record_t record);
    return int'((record[BNG_END_W_COUNTS] & BNG_END_FLAGS_MASK) >> BNG_END_FLAGS_SHIFT);
  endfunction

  // The end record of occasion number, read from the ring while interrupt
  // service is off and before firmware takes it
  task automatic peek_end(int number, output record_t record, output bit found);
    int unsigned wr;
    int unsigned pointer = fw.ring_rd;
    found = 1'b0;
    apb.read(BNG_REG_RING_WR, wr);
    while ((pointer & BNG_RING_PTR_MASK) != (wr & BNG_RING_PTR_MASK)) begin
      record_t seen = env.memory.read_record(fw.ring_base + BNG_RECORD_BYTES * (pointer & BNG_RING_IDX_MASK));
      if ((seen[BNG_REC_W_HEADER] & BNG_REC_TYPE_MASK) == BNG_REC_TYPE_END &&
          (seen[BNG_REC_W_HEADER] & BNG_REC_OCCASION_MASK) >> BNG_REC_OCCASION_SHIFT == number) begin
        record = seen;
        found = 1'b1;
      end
      pointer = fw.next(pointer);
    end
  endtask

  task automatic wait_end_records(bng_expect first, bng_expect second, output record_t first_end,
                                  output record_t second_end);
    bit first_found;
    bit second_found;
    longint unsigned limit = env.pvif.cycle + longint'(occasion_timeout);
    forever begin
      peek_end(first.occasion, first_end, first_found);
      peek_end(second.occasion, second_end, second_found);
      if (first_found && second_found) return;
      if (env.pvif.cycle > limit) begin
        bng_log::error($sformatf("end records of occasions %0d and %0d not written after %0d cycles", first.occasion,
                                 second.occasion, occasion_timeout));
        return;
      end
      env.cycles(100);
    end
  endtask

  // Outcomes of a sweep must change once, from the first outcome at low
  // offsets to the second at high ones. Returns the lowest offset of the
  // second outcome.
  function int sweep_edge(string what, bit outcomes[int], bit low_value);
    int edge_at = 1000;
    int lowest = 1000;
    int highest = -1000;
    foreach (outcomes[offset]) begin
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
      if (outcomes[offset] != low_value && offset < edge_at) edge_at = offset;
    end
    foreach (outcomes[offset])
      if ((outcomes[offset] == low_value) != (offset < edge_at))
        bng_log::error($sformatf("%s: the outcome at offset %0d breaks the single change at %0d", what, offset,
                                 edge_at));
    if (edge_at == 1000 || edge_at == lowest || !outcomes.exists(edge_at - 1))
      bng_log::error($sformatf("%s: the sweep from %0d to %0d does not hold both outcomes side by side (change at %0d)",
                               what, lowest, highest, edge_at));
    return edge_at;
  endfunction

  // ==========================================================================
  // Occasion start corners
  // ==========================================================================

  // A GO for buffer 1 waits for its fill while an occasion of 48 jobs runs
  // on buffer 0. The TLAST that lets it start is placed at each offset from
  // an ABORT access phase. An ABORT that acts in or before the cycle the
  // start is decided cancels the pending GO, aborts the running occasion,
  // and leaves buffer 1 valid. One that acts in the cycle the start takes
  // effect or later finds the new occasion started: the running one is
  // abandoned only, the new one is aborted, and buffer 1 is consumed. The
  // latest TLAST that still lets the occasion start puts the ABORT in the
  // cycle the start takes effect.
  task automatic t_abort_at_start();
    bng_occ_cfg run_cfg = cfg_base(24);
    bng_occ_cfg new_cfg = cfg_base(8);
    bng_image run_image = image_noise(run_cfg);
    bng_image new_image = image_noise(new_cfg);
    int beats = (new_image.llr.size() + 7) / 8;
    int stop_flags = BNG_END_ABANDONED | BNG_END_ABORTED;
    bit cancelled[int];
    int edge_at;
    setup();
    for (int i = 0; i < 24; i++) run_cfg.set_cand(i, i, 0, 'b0011);
    run_image.place_cand(run_cfg, 23, 0, RntiUe, 801);
    for (int i = 0; i < 4; i++) new_cfg.set_cand(i, 2 * i, 1, 'b0001);
    new_image.place_cand(new_cfg, 0, 0, RntiUe, 802);

    for (int offset = -8; offset <= 8; offset++) begin
      bng_expect run_occ;
      bng_expect new_occ;
      bng_fill request;
      record_t run_end;
      record_t new_end;
      longint unsigned offer;
      longint unsigned access;
      longint unsigned first_taken;
      longint unsigned last_taken;
      int unsigned status;
      int tlast;
      int lead;
      bit was_cancelled;

      env.fill_wait(0, run_image, request);
      fw.go(run_cfg, 0, run_image, fill_len(run_image), 1'b0, run_occ);
      run_occ.exact = 1'b0;
      fw.go(new_cfg, 1, new_image, fill_len(new_image), 1'b0, new_occ);
      fw.stop_service();

      lead = beats - 1 - offset;
      offer = env.pvif.cycle + 10;
      access = offer + longint'(lead);
      fork
        timed_write(BNG_REG_CTRL, BNG_CTRL_ABORT, access);
        timed_fill(1, new_image, offer, first_taken, last_taken);
      join
      tlast = int'(last_taken) - int'(access);
      wait_end_records(run_occ, new_occ, run_end, new_end);
      fw.status(status);

      was_cancelled = (end_flags(new_end) & BNG_END_CANCELLED) != 0;
      if (cancelled.exists(tlast) && cancelled[tlast] != was_cancelled)
        bng_log::error($sformatf("abort_at_start: TLAST %0d cycles after the ABORT gives two outcomes", tlast));
      cancelled[tlast] = was_cancelled;
      bng_log::note($sformatf("abort_at_start: TLAST %0d cycles after the ABORT access phase: pending GO %s, end flags %02h and %02h, %0d decodes of the new occasion",
                              tlast, was_cancelled ? "cancelled" : "started", end_flags(run_end),
                              end_flags(new_end), new_end[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK));
      if (was_cancelled) begin
        new_occ.cancel();
        if ((end_flags(run_end) & stop_flags) != BNG_END_ABORTED)
          bng_log::error($sformatf("abort_at_start: GO cancelled with TLAST at %0d, but the running occasion ends with flags %02h, not ABORTED alone",
                                   tlast, end_flags(run_end)));
        if ((status & BNG_STATUS_VALID1) == 0)
          bng_log::error($sformatf("abort_at_start: GO cancelled with TLAST at %0d, but buffer 1 lost its valid flag (STATUS %08h)",
                                   tlast, status));
      end else begin
        new_occ.exact = 1'b0;
        if ((end_flags(run_end) & stop_flags) != BNG_END_ABANDONED)
          bng_log::error($sformatf("abort_at_start: new occasion started with TLAST at %0d, but the running occasion ends with flags %02h, not ABANDONED alone",
                                   tlast, end_flags(run_end)));
        if ((end_flags(new_end) & stop_flags) != BNG_END_ABORTED)
          bng_log::error($sformatf("abort_at_start: new occasion started with TLAST at %0d, but ends with flags %02h, not ABORTED alone",
                                   tlast, end_flags(new_end)));
        if ((status & BNG_STATUS_VALID1) != 0)
          bng_log::error($sformatf("abort_at_start: new occasion started with TLAST at %0d, but buffer 1 is still valid (STATUS %08h)",
                                   tlast, status));
      end

      fw.serve = 1'b1;
      fw.wait_closed(occasion_timeout);
      if (was_cancelled) apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
      env.cycles(4);
      apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_BUSY | BNG_STATUS_PENDING | BNG_STATUS_VALID1);
    end

    edge_at = sweep_edge("abort_at_start", cancelled, 1'b0);
    if (edge_at != 0)
      bng_log::error($sformatf("abort_at_start: the pending GO is cancelled from TLAST %0d, not from the ABORT access cycle",
                               edge_at));
    bng_log::note($sformatf("abort_at_start: the pending GO starts with TLAST up to %0d cycles after the ABORT access phase and is cancelled from %0d",
                            edge_at - 1, edge_at));
  endtask

  // A reuse GO for buffer 1, whose earlier fill has been searched, and the
  // first beat of a new fill into buffer 1 placed at each offset from the GO
  // access phase. A beat taken in or before the cycle the start is decided
  // wins: the occasion waits for the TLAST and searches the new fill. A
  // later beat is held while the occasion searches the old fill, and the
  // fill completes after the buffer is released. Each fill holds a codeword
  // at another candidate, so the records show which fill was searched. The
  // last offset that wins is the deciding cycle.
  task automatic t_first_beat_start();
    bng_occ_cfg cfg = cfg_base(8);
    bng_image current = image_noise(cfg);
    bng_expect occ;
    bit fill_won[int];
    int current_cand = 0;
    int edge_at;
    setup();
    for (int i = 0; i < 4; i++) cfg.set_cand(i, 2 * i, 1, 'b0001);
    current.place_cand(cfg, current_cand, 0, RntiUe, 820);
    occasion(cfg, current, 1, occ);
    expect_detections(occ, 1);

    for (int offset = -6; offset <= 6; offset++) begin
      bng_image next = image_noise(cfg);
      int next_cand = (current_cand + 1) % 4;
      longint unsigned access;
      longint unsigned offer;
      longint unsigned first_taken;
      longint unsigned last_taken;
      int unsigned status;
      bit won;

      next.place_cand(cfg, next_cand, 0, RntiUe, 830 + offset);
      fw.stop_service();
      occ = new(fw.occasion + 1, 1, cfg, current, fill_len(current), BNG_END_REUSED);
      fw.expected.push_back(occ);
      fw.occasion = (fw.occasion + 1) % 65536;

      access = env.pvif.cycle + 12;
      offer = access + longint'(offset);
      fork
        timed_write(BNG_REG_GO, 1 | BNG_GO_REUSE, access);
        timed_fill(1, next, offer, first_taken, last_taken);
      join
      won = first_taken < offer + 20;
      if (first_taken != offer && won)
        bng_log::error($sformatf("first_beat_start: first beat offered at %0d taken at %0d", offset,
                                 int'(first_taken - access)));
      fill_won[offset] = won;
      bng_log::note($sformatf("first_beat_start: first beat offered %0d cycles after the GO access phase, taken after %0d: the %s fill is searched",
                              offset, int'(first_taken - access), won ? "new" : "old"));

      if (won) occ.image = next;
      occ.predict();
      fw.serve = 1'b1;
      fw.wait_closed(occasion_timeout);
      expect_detections(occ, 1);
      fw.status(status);
      if (won && (status & BNG_STATUS_VALID1) != 0)
        bng_log::error($sformatf("first_beat_start: beat at %0d won, but the occasion left the fill valid (STATUS %08h)",
                                 offset, status));
      if (!won) begin
        if ((status & BNG_STATUS_VALID1) == 0)
          bng_log::error($sformatf("first_beat_start: beat at %0d held, but its fill is not valid after the occasion (STATUS %08h)",
                                   offset, status));
        fw.go(cfg, 1, next, fill_len(next), 1'b0, occ);
        fw.wait_closed(occasion_timeout);
        expect_detections(occ, 1);
      end
      current = next;
      current_cand = next_cand;
    end

    edge_at = sweep_edge("first_beat_start", fill_won, 1'b1);
    if (edge_at != 3)
      bng_log::error($sformatf("first_beat_start: the last first beat that wins is %0d cycles after the GO access phase, not 2",
                               edge_at - 1));
    bng_log::note($sformatf("first_beat_start: a first beat up to %0d cycles after the reuse GO access phase wins",
                            edge_at - 1));
    fw.check_counters();
  endtask

  // As abort_at_start, with a reuse GO for buffer 0 in place of the ABORT.
  // A GO that acts in or before the cycle the start is decided cancels the
  // pending GO, which leaves buffer 1 valid, and abandons the running
  // occasion itself. One that acts in the cycle the start takes effect or
  // later finds the pending occasion started: it abandoned the running one
  // and is abandoned in turn by the reuse GO, before it issues a job
  // because decodes of the running occasion are still in flight, and
  // buffer 1 is consumed. The GO acts in the cycle after its access phase and the start
  // is decided in the cycle after the TLAST, so the TLAST of the access
  // cycle is the last that cancels. The reuse occasion runs exactly.
  task automatic t_go_at_start();
    bng_occ_cfg run_cfg = cfg_base(24);
    bng_occ_cfg new_cfg = cfg_base(8);
    bng_image run_image = image_noise(run_cfg);
    bng_image new_image = image_noise(new_cfg);
    int beats = (new_image.llr.size() + 7) / 8;
    int stop_flags = BNG_END_ABANDONED | BNG_END_ABORTED;
    bit cancelled[int];
    int edge_at;
    setup();
    for (int i = 0; i < 24; i++) run_cfg.set_cand(i, i, 0, 'b0011);
    run_image.place_cand(run_cfg, 23, 0, RntiUe, 841);
    for (int i = 0; i < 4; i++) new_cfg.set_cand(i, 2 * i, 1, 'b0001);
    new_image.place_cand(new_cfg, 0, 0, RntiUe, 842);
    run_image.place_cand(new_cfg, 1, 0, RntiUe, 843);

    for (int offset = -6; offset <= 6; offset++) begin
      bng_expect run_occ;
      bng_expect new_occ;
      bng_expect reuse_occ;
      bng_fill request;
      record_t run_end;
      record_t new_end;
      longint unsigned offer;
      longint unsigned access;
      longint unsigned first_taken;
      longint unsigned last_taken;
      int unsigned status;
      int tlast;
      int lead;
      bit was_cancelled;

      env.fill_wait(0, run_image, request);
      fw.go(run_cfg, 0, run_image, fill_len(run_image), 1'b0, run_occ);
      run_occ.exact = 1'b0;
      fw.go(new_cfg, 1, new_image, fill_len(new_image), 1'b0, new_occ);
      fw.stop_service();
      reuse_occ = new(fw.occasion + 1, 0, new_cfg, run_image, fill_len(run_image), BNG_END_REUSED);
      reuse_occ.predict();
      fw.expected.push_back(reuse_occ);
      fw.occasion = (fw.occasion + 1) % 65536;

      lead = beats - 1 - offset;
      offer = env.pvif.cycle + 10;
      access = offer + longint'(lead);
      fork
        timed_write(BNG_REG_GO, BNG_GO_REUSE, access);
        timed_fill(1, new_image, offer, first_taken, last_taken);
      join
      tlast = int'(last_taken) - int'(access);
      wait_end_records(run_occ, new_occ, run_end, new_end);
      fw.status(status);

      was_cancelled = (end_flags(new_end) & BNG_END_CANCELLED) != 0;
      if (cancelled.exists(tlast) && cancelled[tlast] != was_cancelled)
        bng_log::error($sformatf("go_at_start: TLAST %0d cycles after the GO gives two outcomes", tlast));
      cancelled[tlast] = was_cancelled;
      bng_log::note($sformatf("go_at_start: TLAST %0d cycles after the GO access phase: pending GO %s, end flags %02h and %02h, %0d decodes of the pending occasion",
                              tlast, was_cancelled ? "cancelled" : "started", end_flags(run_end),
                              end_flags(new_end), new_end[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK));
      if (was_cancelled != (tlast >= 0))
        bng_log::error($sformatf("go_at_start: TLAST %0d cycles after the GO access phase, pending GO %s, expected %s",
                                 tlast, was_cancelled ? "cancelled" : "started",
                                 tlast >= 0 ? "cancelled" : "started"));
      if ((end_flags(run_end) & stop_flags) != BNG_END_ABANDONED)
        bng_log::error($sformatf("go_at_start: TLAST at %0d, the running occasion ends with flags %02h, not ABANDONED alone",
                                 tlast, end_flags(run_end)));
      if (was_cancelled) begin
        new_occ.cancel();
        if ((status & BNG_STATUS_VALID1) == 0)
          bng_log::error($sformatf("go_at_start: GO cancelled with TLAST at %0d, but buffer 1 lost its valid flag (STATUS %08h)",
                                   tlast, status));
      end else begin
        new_occ.exact = 1'b0;
        if ((end_flags(new_end) & stop_flags) != BNG_END_ABANDONED ||
            (new_end[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK) != 0)
          bng_log::error($sformatf("go_at_start: pending occasion started with TLAST at %0d, but ends with flags %02h and %0d decodes, not ABANDONED before its first job",
                                   tlast, end_flags(new_end), new_end[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK));
        if ((status & BNG_STATUS_VALID1) != 0)
          bng_log::error($sformatf("go_at_start: pending occasion started with TLAST at %0d, but buffer 1 is still valid (STATUS %08h)",
                                   tlast, status));
      end

      fw.serve = 1'b1;
      fw.wait_closed(occasion_timeout);
      expect_detections(reuse_occ, 1);
      if (was_cancelled) apb.write(BNG_REG_CTRL, BNG_CTRL_DISCARD1);
      env.cycles(4);
      apb.expect_read(BNG_REG_STATUS, 0, BNG_STATUS_BUSY | BNG_STATUS_PENDING | BNG_STATUS_VALID1);
    end

    edge_at = sweep_edge("go_at_start", cancelled, 1'b0);
    if (edge_at != 0)
      bng_log::error($sformatf("go_at_start: the pending GO is cancelled from TLAST %0d, not from the GO access cycle",
                               edge_at));
    bng_log::note($sformatf("go_at_start: the pending GO starts with TLAST up to %0d cycles after the GO access phase and is cancelled from %0d",
                            edge_at - 1, edge_at));
  endtask

  // ==========================================================================
  // Both cores completing in one cycle
  // ==========================================================================

  // Two AL 4 candidates at E = 512, one job each and both detected. Core 0
  // takes candidate 0 and core 1 candidate 1, whose rate recovery follows
  // the first, so a smaller payload on candidate 1 lets both decodes end in
  // one cycle. Each pair below does so. When both results rise together the
  // ring must hold core 0's record and then core 1's, and at least one
  // occasion must reach that case. +BOTH_SWEEP=<first payload> replaces the
  // pairs with every second payload from 12 to 140, and the log gives the
  // cycles between the two results of each.
  task automatic t_both_finish();
    int first[$] = '{140, 139, 120};
    int second[$] = '{95, 94, 61};
    int sweep = plusarg_int("BOTH_SWEEP", 0);
    int together = 0;
    setup();
    if (sweep != 0) begin
      first.delete();
      second.delete();
      for (int a = A_MIN; a <= A_MAX; a++) begin
        first.push_back(sweep);
        second.push_back(a);
      end
    end

    foreach (first[k]) begin
      bng_occ_cfg cfg = cfg_base(8, 128);
      bng_image image;
      bng_expect occ;
      int unsigned count = both_detect_count;
      cfg.sizes = '{first[k], second[k], 40, 140};
      cfg.set_cand(0, 0, 2, 'b0001);
      cfg.set_cand(1, 4, 2, 'b0010);
      image = image_noise(cfg);
      image.place_cand(cfg, 0, 0, RntiUe, 790 + k);
      image.place_cand(cfg, 1, 1, RntiUe, 890 + k);
      occasion(cfg, image, 0, occ);
      expect_detections(occ, 2);
      bng_log::note($sformatf("both_finish: A = %0d on core 0 and %0d on core 1, core 1 result %0d cycles after core 0",
                              first[k], second[k], int'(result_rise[1]) - int'(result_rise[0])));
      if (both_detect_count == count) continue;
      together++;
      if (both_detect_count != count + 1 || occ.seen_core.size() != 2 || occ.seen_core[0] != 0 ||
          occ.seen_core[1] != 1)
        bng_log::error($sformatf("both_finish: both cores completed detections in cycle %0d, and the ring holds records from cores %p",
                                 both_detect_cycle, occ.seen_core));
    end

    if (together == 0)
      bng_log::error($sformatf("both_finish: no occasion of %0d ended both detecting decodes in one cycle", first.size()));
    bng_log::note($sformatf("both_finish: %0d of %0d occasions ended both detecting decodes in one cycle", together,
                            first.size()));
  endtask

endclass

// ============================================================================
// tb_core.sv : decoder core against the fixed-point model
// ============================================================================

module tb_core;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_dpi_pkg::*;
  import bng_tb_pkg::*;
  import bng_core_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and core
  // ==========================================================================

  localparam int unsigned ChanCredits = 2;
  localparam int unsigned JunkW = 512;
  localparam int LagRoundsMax = int'(CRC_LAG_ROUNDS);

  logic clk;
  logic rst_ni;

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_ni)
  );

  logic                           load_start;
  core_job_t                      load_job;
  logic                           chan_we;
  logic         [CHAN_ADDR_W-1:0] chan_addr;
  chan_word_t                     chan_data;
  logic                           load_done;
  logic         [      N_MAX-1:0] frozen;
  logic                           result_valid;
  core_result_t                   result;
  logic                           result_ready;
  logic                           chan_release;
  logic                           busy;
  logic                           trace_valid;
  sel_bcast_t                     trace_sel;
  metric_t      [          L-1:0] trace_metrics;

  bng_core #(
      .Build (BUILD_UE),
      .CoreId(0)
  ) u_core (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .load_start_i   (load_start),
      .load_job_i     (load_job),
      .chan_we_i      (chan_we),
      .chan_addr_i    (chan_addr),
      .chan_data_i    (chan_data),
      .load_done_i    (load_done),
      .frozen_i       (frozen),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .chan_release_o (chan_release),
      .busy_o         (busy),
      .trace_valid_o  (trace_valid),
      .trace_sel_o    (trace_sel),
      .trace_metrics_o(trace_metrics)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  string         test_name;
  int            seed;
  int            watchdog_limit;
  int            job_count;
  int            ready_percent;
  int            stall_percent;
  int            stall_max;
  int            gap_percent;
  int            gap_max;
  bit            idle_noise;
  bng_rng        rng;
  bng_rng        traffic;

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  core_case      load_queue             [$];
  core_case      pending                [$];
  core_case      trace_queue            [$];

  longint        cycle;
  longint        last_accept_cycle;
  int            credits;
  int            submitted;
  int            checked;
  longint        rounds_checked;
  bit            started;

  // Rounds a lagging CRC check lets through after an early end
  int            lag_decodes;
  int            lag_rounds_seen;
  int            lag_rounds_most;

  int            ready_stall;
  int            most_outstanding;

  // Counted as the statistics runs count them
  frame_counts_t counts;

  // Reset requests, served by the loader
  int            reset_cycles_requested;
  int            resets;
  int            dropped;
  bit            loading;
  int            loads_after_reset;

  // Busy edges for the cycle table
  longint        busy_rise_cycle;
  longint        busy_fall_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Failure report
  // ==========================================================================

  function automatic void fail(core_case c, string what);
    if (c != null) begin
      $display("tb_core: FAIL case %s", c.describe());
      $display("tb_core: FAIL expected %s", c.expected_text());
      if (!c.load_done_seen) begin
        $display("tb_core: FAIL before the case was loaded");
      end else if (c.rounds_seen < c.rounds) begin
        $display("tb_core: FAIL first differing round %0d of %0d", c.rounds_seen, c.rounds);
      end else begin
        $display("tb_core: FAIL no differing round, all %0d rounds equal", c.rounds);
      end
    end
    $display("tb_core: FAIL cycle %0d test %s seed %0d: %s", cycle, test_name, seed, what);
    $fatal(1, "tb_core: %s", what);
  endfunction

  // The payload and descriptor are left to the first-difference message
  // verilator lint_off UNUSEDSIGNAL
  function automatic string seen_text(core_result_t seen);
    return $sformatf(
        "seen detected=%0d early=%0d rnti=%04h slot=%0d margin=%0d",
        seen.detected,
        seen.early,
        seen.rnti,
        seen.rnti_slot,
        int'(seen.margin)
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Load driver
  // ==========================================================================

  function automatic logic [JunkW-1:0] junk();
    logic [JunkW-1:0] value;
    for (int i = 0; i < JunkW / 32; i++) value[32*i+:32] = traffic.next32();
    return value;
  endfunction

  // Idle cycles carry random data, so the core must qualify every field
  // verilator lint_off UNUSEDSIGNAL
  // Only part of the random word is needed.
  task automatic drive_idle();
    logic [JunkW-1:0] noise = idle_noise ? junk() : '0;
    load_start <= 1'b0;
    load_job   <= core_job_t'(noise[$bits(core_job_t)-1:0]);
    chan_we    <= 1'b0;
    chan_addr  <= CHAN_ADDR_W'(noise[JunkW-1-:CHAN_ADDR_W]);
    chan_data  <= chan_word_t'(noise[JunkW-CHAN_ADDR_W-1-:$bits(chan_word_t)]);
    load_done  <= 1'b0;
    frozen     <= idle_noise ? junk() : '0;
  endtask
  // verilator lint_on UNUSEDSIGNAL

  function automatic int draw_gap();
    return traffic.chance(gap_percent) ? traffic.range(1, gap_max) : 0;
  endfunction

  // One clock edge inside a load. Returns 1 when a reset is waiting, and the
  // load is then given up.
  task automatic next_cycle(output bit aborted);
    @(posedge clk);
    drive_idle();
    aborted = reset_cycles_requested > 0;
  endtask

  task automatic skip_cycles(int cycles, output bit aborted);
    aborted = 1'b0;
    repeat (cycles) begin
      next_cycle(aborted);
      if (aborted) return;
    end
  endtask

  // Called on a clock edge with idle values already driven. load_start goes
  // out in this cycle.
  task automatic load(core_case c);
    int order[$];
    bit aborted;
    bit share_start;
    bit share_done;

    credits--;
    pending.push_back(c);
    trace_queue.push_back(c);
    if (pending.size() > most_outstanding) most_outstanding = pending.size();
    loading = 1'b1;

    load_start <= 1'b1;
    load_job   <= c.descriptor;

    // Words go in random order. The first may share the load_start cycle and
    // the last the load_done cycle.
    traffic.permutation(c.n / CHAN_LLRS, order);
    share_start = traffic.chance(25);
    share_done  = traffic.chance(25);
    foreach (order[i]) begin
      if (i != 0 || !share_start) begin
        skip_cycles(draw_gap(), aborted);
        if (!aborted) next_cycle(aborted);
        if (aborted) return;
      end
      chan_we   <= 1'b1;
      chan_addr <= CHAN_ADDR_W'(order[i]);
      chan_data <= c.chan_word(order[i]);
    end

    if (!share_done) begin
      skip_cycles(draw_gap(), aborted);
      if (!aborted) next_cycle(aborted);
      if (aborted) return;
    end
    load_done <= 1'b1;
    frozen    <= c.frozen_mask(traffic);
    c.load_done_seen = 1'b1;
    c.load_done_cycle = cycle;
    loading = 1'b0;
  endtask

  // Every job in the core is forgotten. The task returns on the edge that
  // releases reset, so the next load starts in the first cycle after it.
  task automatic serve_reset();
    int cycles = reset_cycles_requested;
    resets++;
    dropped += pending.size();
    foreach (pending[i]) pending[i].dispose();
    pending.delete();
    trace_queue.delete();
    loading = 1'b0;
    u_clock.reset(cycles);
    credits = ChanCredits;
    reset_cycles_requested = 0;
  endtask

  initial begin : loader
    automatic int start_gap = 0;
    automatic bit just_reset = 1'b0;
    @(posedge clk);
    forever begin
      drive_idle();
      if (reset_cycles_requested > 0) begin
        serve_reset();
        start_gap  = 0;
        just_reset = 1'b1;
        continue;
      end
      if (started && load_queue.size() > 0 && credits > 0) begin
        if (start_gap > 0) begin
          start_gap--;
        end else begin
          if (just_reset) loads_after_reset++;
          load(load_queue.pop_front());
          start_gap = draw_gap();
          if (reset_cycles_requested > 0) continue;
        end
      end
      just_reset = 1'b0;
      @(posedge clk);
    end
  end

  // ==========================================================================
  // Channel buffer credits
  // ==========================================================================

  initial begin : credit_monitor
    forever begin
      @(negedge clk);
      if (started && chan_release) begin
        credits++;
        if (credits > ChanCredits) fail(null, "chan_release_o with no loaded channel buffer");
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  task automatic first_offer(core_case c);
    string difference;

    c.offered     = 1'b1;
    c.offer_cycle = cycle;

    // Every round of this decode must have been seen by now
    if (c.rounds_seen < c.rounds) begin
      fail(c, $sformatf(
           "result offered after %0d selection rounds, model has %0d", c.rounds_seen, c.rounds));
    end
    if (trace_queue.size() > 0 && trace_queue[0] == c) void'(trace_queue.pop_front());
    if (c.extra_rounds > 0) begin
      lag_decodes++;
      lag_rounds_seen += c.extra_rounds;
      if (c.extra_rounds > lag_rounds_most) lag_rounds_most = c.extra_rounds;
    end

    difference = c.compare(result);
    if (difference != "") fail(c, {difference, "; ", seen_text(result)});
    difference = c.check_expectation(result);
    if (difference != "") fail(c, {difference, "; ", seen_text(result)});
  endtask

  task automatic accept(core_case c);
    checked++;
    c.count(result, counts);
    last_accept_cycle = cycle;
    void'(pending.pop_front());
    c.dispose();
  endtask

  function automatic bit next_ready();
    if (ready_stall > 0) begin
      ready_stall--;
      return 1'b0;
    end
    if (traffic.chance(stall_percent)) begin
      ready_stall = traffic.range(1, stall_max);
      return 1'b0;
    end
    return traffic.chance(ready_percent);
  endfunction

  initial begin : result_monitor
    core_result_t held;
    bit           holding;

    holding = 1'b0;
    result_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_ni) begin
        if (started && (result_valid || trace_valid || chan_release || busy)) begin
          fail(null, "core output active in reset");
        end
        holding = 1'b0;
      end else if (result_valid) begin
        if (pending.size() == 0 || !pending[0].load_done_seen) begin
          fail(null, "result offered with no loaded job");
        end
        if (!holding) first_offer(pending[0]);
        else if (result !== held) fail(pending[0], "result_o changed while waiting for ready");
        if (result_ready) begin
          accept(pending[0]);
          holding = 1'b0;
        end else begin
          held    = result;
          holding = 1'b1;
        end
      end else if (holding) begin
        fail(pending[0], "result_valid_o dropped before result_ready_i");
      end

      @(posedge clk);
      result_ready <= next_ready();
    end
  end

  // ==========================================================================
  // Selection trace
  // ==========================================================================

  // Both rows of a round, slot by slot, as parent/choice/metric
  function automatic string round_rows(core_case c, int r, int count);
    string expected = "";
    string seen = "";
    for (int slot = 0; slot < L; slot++) begin
      if (slot < count) begin
        int parent = bng_dpi_dec_round_parent(c.dec, r, slot);
        int choice = bng_dpi_dec_round_choice(c.dec, r, slot);
        int metric = bng_dpi_dec_round_metric(c.dec, r, slot);
        expected = {expected, $sformatf(" %0d/%0d/%0d", parent, choice, metric)};
      end
      if (trace_sel.active[slot]) begin
        int parent = int'(trace_sel.parent[slot]);
        int choice = int'(trace_sel.choice[slot]);
        int metric = int'(trace_metrics[slot]);
        seen = {seen, $sformatf(" %0d/%0d/%0d", parent, choice, metric)};
      end
    end
    return $sformatf("parent/choice/metric expected%s, seen%s", expected, seen);
  endfunction

  task automatic check_round(core_case c);
    int r = c.rounds_seen;
    int count;
    logic [L-1:0] active;
    string rows;

    if (r >= c.rounds) begin
      fail(c, $sformatf("selection round %0d beyond the model's %0d", r, c.rounds));
    end
    count  = bng_dpi_dec_round_active(c.dec, r);
    active = L'((1 << count) - 1);
    if (trace_sel.active !== active) begin
      rows = round_rows(c, r, count);
      fail(c, $sformatf(
           "round %0d: active expected %b seen %b, %s", r, active, trace_sel.active, rows));
    end

    for (int slot = 0; slot < count; slot++) begin
      bit differs = int'(trace_sel.parent[slot]) != bng_dpi_dec_round_parent(c.dec, r, slot);
      differs |= int'(trace_sel.choice[slot]) != bng_dpi_dec_round_choice(c.dec, r, slot);
      differs |= int'(trace_metrics[slot]) != bng_dpi_dec_round_metric(c.dec, r, slot);
      if (differs) begin
        rows = round_rows(c, r, count);
        fail(c, $sformatf("round %0d slot %0d differs, %s", r, slot, rows));
      end
    end

    c.rounds_seen++;
    rounds_checked++;

    // An early-terminated decode stays at the head for its lagging rounds
    if (c.rounds_seen == c.rounds && bng_dpi_dec_early(c.dec) == 0) void'(trace_queue.pop_front());
  endtask

  // A round past the model's last, in a decode the model ended early. The
  // walk may go on until the lagging check reports, at most CRC_LAG_ROUNDS
  // rounds, and they must be the rounds of the walk carried on as if no slot
  // were flagged.
  task automatic check_lag_round(core_case c);
    int r = c.rounds_seen;
    int count;
    logic [L-1:0] active;
    bit differs;

    c.extra_rounds++;
    if (c.extra_rounds > LagRoundsMax) begin
      fail(c, $sformatf(
           "%0d selection rounds after the model's early end at round %0d, CRC_LAG_ROUNDS is %0d",
           c.extra_rounds,
           c.rounds,
           LagRoundsMax
           ));
    end
    if (r >= c.walk_rounds) begin
      fail(c, $sformatf("selection round %0d beyond the end of the walk at %0d", r, c.walk_rounds));
    end

    count   = bng_dpi_dec_round_active(c.dec, r);
    active  = L'((1 << count) - 1);
    differs = trace_sel.active !== active;
    for (int slot = 0; slot < count; slot++) begin
      differs |= int'(trace_sel.parent[slot]) != bng_dpi_dec_round_parent(c.dec, r, slot);
      differs |= int'(trace_sel.choice[slot]) != bng_dpi_dec_round_choice(c.dec, r, slot);
      differs |= int'(trace_metrics[slot]) != bng_dpi_dec_round_metric(c.dec, r, slot);
    end
    if (differs) begin
      fail(c, $sformatf(
           "lagging round %0d after the early end differs from the walk carried on, %s",
           r,
           round_rows(
               c, r, count
           )
           ));
    end
    c.rounds_seen++;
    rounds_checked++;
  endtask

  // A decode's first round has two survivors of slot 0, and every later round
  // has at least four, which tells lagging rounds from the next decode's.
  task automatic take_round();
    core_case c;

    if (trace_queue.size() == 0) fail(null, "selection round with no job in the core");
    c = trace_queue[0];
    if (c.rounds_seen >= c.rounds) begin
      if (trace_sel.active !== L'(2'b11)) begin
        check_lag_round(c);
        return;
      end
      void'(trace_queue.pop_front());
      if (trace_queue.size() == 0) begin
        fail(c, "a first selection round follows this decode with no job loaded");
      end
      c = trace_queue[0];
    end
    if (!c.load_done_seen) fail(c, "selection round before load_done");
    check_round(c);
  endtask

  initial begin : trace_monitor
    forever begin
      @(negedge clk);
      if (started && rst_ni && trace_valid) take_round();
    end
  end

  // ==========================================================================
  // Busy edges and watchdog
  // ==========================================================================

  initial begin : busy_monitor
    automatic bit busy_q = 1'b0;
    forever begin
      @(negedge clk);
      if (started && rst_ni) begin
        if (busy && !busy_q) busy_rise_cycle = cycle;
        if (!busy && busy_q) busy_fall_cycle = cycle;
        busy_q = busy;
      end
    end
  end

  initial begin : watchdog
    forever begin
      @(negedge clk);
      if (started && pending.size() > 0 && pending[0].load_done_seen && !pending[0].offered) begin
        automatic longint since = pending[0].load_done_cycle;
        if (last_accept_cycle > since) since = last_accept_cycle;
        if (cycle - since > longint'(watchdog_limit)) begin
          automatic string what = $sformatf("no result within %0d cycles", watchdog_limit);
          fail(pending[0], $sformatf(
               "%s, %0d of %0d rounds seen", what, pending[0].rounds_seen, pending[0].rounds));
        end
      end
    end
  end

  // ==========================================================================
  // Job submission
  // ==========================================================================

  function automatic core_case make_case(string group, int a, int e, real snr_db, int flags,
                                         rnti_kind_e rnti_kind, expect_e outcome);
    core_case c = new(
        group, a, e, int'(rng.next32() & 32'h7FFF_FFFF), snr_db, flags, rnti_kind, outcome
    );
    if (!c.create(rng)) fail(c, "the model refused a valid job");
    return c;
  endfunction

  function automatic void enqueue(core_case c);
    load_queue.push_back(c);
    submitted++;
  endfunction

  function automatic core_case submit(string group, int a, int e, real snr_db, int flags,
                                      rnti_kind_e rnti_kind, expect_e outcome);
    core_case c = make_case(group, a, e, snr_db, flags, rnti_kind, outcome);
    enqueue(c);
    return c;
  endfunction

  task automatic drain();
    while (load_queue.size() > 0 || pending.size() > 0) @(posedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // E from the NR CCE sizes (108 LLRs per CCE) or anywhere from K to E_MAX
  function automatic int pick_e(int a);
    int k = a + CRC_LEN;
    int sizes[$];
    for (int al = 1; al <= 16; al *= 2) if (108 * al >= k) sizes.push_back(108 * al);
    if (rng.chance(50)) return rng.pick(sizes);
    return rng.range((k > 32) ? k : 32, E_MAX);
  endfunction

  function automatic rnti_kind_e pick_rnti_kind();
    int draw = rng.range(0, 99);
    if (draw < 50) return RntiOne;
    if (draw < 80) return RntiRandom;
    if (draw < 90) return RntiDuplicate;
    return RntiLast;
  endfunction

  task automatic run_random();
    for (int i = 0; i < job_count; i++) begin
      int  a = rng.range(A_MIN, A_MAX);
      int  e = pick_e(a);
      real snr = waterfall_snr(a, e) + rng.uniform(-1.5, 1.5);
      void'(submit("random", a, e, snr, 0, pick_rnti_kind(), ExpectAny));
    end
  endtask

  // Directed codes, with N and mode worked out by hand from TS 38.212,
  // sections 5.3.1 and 5.4.1.2, so a misplaced corner is caught.
  typedef struct {
    string name;
    int    a;
    int    e;
    int    n_log2;
    int    mode;
  } corner_t;

  task automatic run_corners();
    corner_t corners[$];
    corners = '{
        '{"A min, E = K", 12, 36, 6, ModeShortening},
        '{"A min, AL 1", 12, 108, 7, ModePuncturing},
        '{"A min, E > 2N", 12, 1728, 9, ModeRepetition},
        '{"A min, E max", 12, 2048, 9, ModeRepetition},
        '{"A max, E = K", 140, 164, 8, ModeShortening},
        '{"A max, AL 2", 140, 216, 8, ModeShortening},
        '{"A max, AL 8", 140, 864, 9, ModeRepetition},
        '{"A max, E > 2N", 140, 2048, 9, ModeRepetition},
        '{"E > 2N", 60, 1100, 9, ModeRepetition},
        '{"16K = 7E puncture", 25, 112, 7, ModePuncturing},
        '{"16K = 7E + 16 shorten", 26, 112, 7, ModeShortening},
        '{"16K > 7E by 7", 25, 111, 7, ModeShortening},
        '{"16K = 7E puncture", 74, 224, 8, ModePuncturing},
        '{"16K > 7E shorten", 75, 224, 8, ModeShortening},
        '{"16K = 7E puncture", 130, 352, 9, ModePuncturing},
        '{"16K > 7E shorten", 131, 352, 9, ModeShortening},
        '{"puncture 4E < 3N", 40, 160, 8, ModePuncturing},
        '{"puncture 4E < 3N", 100, 300, 9, ModePuncturing},
        '{"8E = 9 x 2^(c-1)", 16, 72, 6, ModeRepetition},
        '{"8E = 9 x 2^(c-1), 16K > 9E", 17, 72, 7, ModeShortening},
        '{"8E > 9 x 2^(c-1)", 16, 73, 7, ModeShortening},
        '{"16K < 9E by 16", 56, 144, 7, ModeRepetition},
        '{"16K = 9E", 57, 144, 8, ModeShortening},
        '{"16K < 9E by 16", 137, 288, 8, ModeRepetition},
        '{"16K = 9E", 138, 288, 9, ModeShortening},
        '{"E = N - 1 puncture", 40, 511, 9, ModePuncturing},
        '{"E = N repetition", 40, 512, 9, ModeRepetition},
        '{"16K > 7E shorten", 40, 146, 8, ModeShortening},
        '{"16K < 7E puncture", 40, 147, 8, ModePuncturing},
        '{"E = N - 1 shorten", 100, 255, 8, ModeShortening},
        '{"E = N repetition", 100, 256, 8, ModeRepetition},
        '{"E > 2N", 100, 1100, 9, ModeRepetition}
    };

    foreach (corners[i]) begin
      corner_t corner = corners[i];
      core_case c;
      real snr = waterfall_snr(corner.a, corner.e);

      c = submit(corner.name, corner.a, corner.e, 0.0, JobNoiseless, RntiOne, ExpectDetect);
      if (c.n_log2 != corner.n_log2 || c.mode != corner.mode) begin
        fail(c, $sformatf("corner misplaced: intended n=%0d mode=%0d", corner.n_log2, corner.mode));
      end
      void'(submit(corner.name, corner.a, corner.e, snr, 0, RntiOne, ExpectAny));
      void'(submit(
          {corner.name, ", saturated"}, corner.a, corner.e, 0.0, JobSaturated, RntiOne, ExpectDetect
      ));
    end

    // RNTI tables
    for (int i = 0; i < 4; i++) begin
      int a = rng.range(A_MIN, A_MAX);
      int e = pick_e(a);
      void'(submit("no valid RNTI", a, e, 0.0, JobNoiseless, RntiNone, ExpectNone));
      void'(submit("duplicate RNTIs", a, e, 0.0, JobNoiseless, RntiDuplicate, ExpectDetect));
      void'(submit("RNTI in slot 3 only", a, e, 0.0, JobNoiseless, RntiLast, ExpectDetect));
      void'(submit(
          "duplicate RNTIs, noisy", a, e, waterfall_snr(a, e), 0, RntiDuplicate, ExpectAny
      ));
    end
  endtask

  task automatic run_noiseless();
    for (int a = A_MIN; a <= A_MAX; a++) begin
      void'(submit("noiseless", a, pick_e(a), 0.0, JobNoiseless, RntiOne, ExpectDetect));
    end
  endtask

  task automatic run_early();
    int sizes[$] = '{164, 216, 300, 432, 512, 864, 1024, 1728, 2048};
    foreach (sizes[i]) begin
      void'(submit(
          "noise only",
          A_MAX,
          sizes[i],
          waterfall_snr(
              A_MAX, sizes[i]
          ),
          JobNoiseOnly,
          RntiOne,
          ExpectEarly
      ));
    end
  endtask

  // Both channel buffers are loaded ahead while results back up
  task automatic run_back_to_back();
    int payloads[$] = '{140, 12, 40, 100, 26, 60, 137, 12, 138, 74, 20, 130};
    int sizes[$] = '{2048, 36, 108, 300, 112, 216, 288, 1728, 288, 224, 64, 352};
    for (int pass = 0; pass < 2; pass++) begin
      foreach (payloads[i]) begin
        int a = payloads[i];
        int e = sizes[i];
        if (rng.chance(50)) begin
          void'(submit("back to back", a, e, 0.0, JobNoiseless, RntiOne, ExpectDetect));
        end else begin
          void'(submit("back to back", a, e, waterfall_snr(a, e), 0, pick_rnti_kind(), ExpectAny));
        end
      end
    end
  endtask

  // ==========================================================================
  // Fast leaves
  // ==========================================================================

  // Leaf kinds as counted by the model: 2 REP, 3 RATE1, 4 SPC
  typedef struct {
    string name;
    int    a;
    int    e;
    int    kind;
    int    size;
  } leaf_case_t;

  // Codes whose largest leaf of a kind has the largest size that kind can
  // take, found from the model's labels over every (A, E). No code has a REP
  // leaf above 256.
  task automatic run_leaves();
    leaf_case_t cases[$];
    cases = '{
        '{"REP 256, puncture", 12, 292, 2, 256},
        '{"REP 256, repetition", 16, 512, 2, 256},
        '{"REP 256, E > 2N", 18, 2042, 2, 256},
        '{"RATE1 32, N = 64", 22, 46, 3, 32},
        '{"RATE1 32, shorten", 140, 164, 3, 32},
        '{"RATE1 32, E > 2N", 140, 2048, 3, 32},
        '{"SPC 32, N = 64", 21, 46, 4, 32},
        '{"SPC 32, repetition", 100, 1024, 4, 32},
        '{"SPC 32, shorten", 140, 260, 4, 32}
    };

    foreach (cases[i]) begin
      leaf_case_t leaf = cases[i];
      core_case   c;

      c = submit(leaf.name, leaf.a, leaf.e, 0.0, JobNoiseless, RntiOne, ExpectDetect);
      if (bng_dpi_dec_leaf_size_max(c.dec, leaf.kind) != leaf.size) begin
        fail(c, $sformatf(
             "directed case misplaced: largest leaf of kind %0d is %0d, intended %0d",
             leaf.kind,
             bng_dpi_dec_leaf_size_max(
                 c.dec, leaf.kind
             ),
             leaf.size
             ));
      end
      void'(submit(
          leaf.name, leaf.a, leaf.e, waterfall_snr(leaf.a, leaf.e), 0, RntiOne, ExpectAny
      ));
      void'(submit(
          leaf.name, leaf.a, leaf.e, waterfall_snr(leaf.a, leaf.e) - 1.0, 0, RntiOne, ExpectAny
      ));
      void'(submit(
          {leaf.name, ", saturated"}, leaf.a, leaf.e, 0.0, JobSaturated, RntiOne, ExpectDetect
      ));
    end
  endtask

  // CRC bits decided in REP, RATE1 and SPC leaves, with u and x apart on the
  // best path in at least one of them, so a leaf that hands x to the CRC
  // fails. A = 140, E = 308 places CRC bits in all three kinds; no A = 40
  // code has one in a REP leaf.
  task automatic run_dr4();
    int payloads[$] = '{40, 40, 140, 140, 140};
    int sizes[$] = '{1024, 108, 308, 2048, 260};

    foreach (payloads[i]) begin
      for (int trial = 0; trial < 4; trial++) begin
        bit noiseless = trial < 2;
        real snr = noiseless ? 0.0 : waterfall_snr(payloads[i], sizes[i]);
        int flags = noiseless ? JobNoiseless : 0;
        expect_e outcome = noiseless ? ExpectDetect : ExpectAny;
        core_case c = null;
        int differing = 0;
        int tries = 0;

        // Draw seeds until the best path has a CRC bit with u and x apart
        while (differing == 0 && tries < 32) begin
          if (c != null) c.dispose();
          c = make_case("DR4 u and x", payloads[i], sizes[i], snr, flags, RntiOne, outcome);
          differing = bng_dpi_dec_crc_bits_ux(c.dec);
          tries++;
        end
        if (differing == 0) fail(c, "no seed gives a CRC bit with u and x apart");
        enqueue(c);
      end
    end
  endtask

  // ==========================================================================
  // Early termination with a lagging CRC check
  // ==========================================================================

  // Decodes the model ends early are followed at once by the next load, so
  // the lagging rounds of one decode meet the first rounds of the next.
  task automatic run_lag();
    int early_jobs = 0;

    for (int i = 0; i < 36; i++) begin
      int a = (i % 4 == 0) ? A_MIN : (i % 4 == 1) ? 40 : (i % 4 == 2) ? 100 : A_MAX;
      int e = pick_e(a);
      core_case c;

      case (i % 6)
        0: c = submit("noise only", a, e, waterfall_snr(a, e), JobNoiseOnly, RntiFour, ExpectEarly);
        1: c = submit("no valid RNTI", a, e, 0.0, JobNoiseless, RntiNone, ExpectNone);
        2:
        c = submit("below the waterfall", a, e, waterfall_snr(a, e) - 4.0, 0, RntiOne, ExpectAny);
        3:
        c = submit("noise only", a, e, waterfall_snr(a, e) + 3.0, JobNoiseOnly, RntiOne,
                   ExpectEarly);
        4: c = submit("wrong RNTI", a, e, 0.0, JobNoiseless, RntiRandom, ExpectAny);
        default: c = submit("after an early end", a, e, 0.0, JobNoiseless, RntiOne, ExpectDetect);
      endcase
      if (bng_dpi_dec_early(c.dec) != 0) early_jobs++;
    end
    drain();

    $display(
        "tb_core: %0d of %0d decodes ended early in the model, %0d showed lagging rounds, %0d rounds in all, at most %0d in one (CRC_LAG_ROUNDS %0d)",
        early_jobs, submitted, lag_decodes, lag_rounds_seen, lag_rounds_most, LagRoundsMax);
    if (early_jobs < 12)
      fail(null, $sformatf("only %0d decodes ended early in the model", early_jobs));
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================

  task automatic run_reset();
    int landed[3] = '{0, 0, 0};

    for (int i = 0; i < 12; i++) begin
      int target = i % 3;
      int waited = 0;

      for (int j = 0; j < 3; j++) begin
        int a = rng.range(A_MIN, A_MAX);
        int e = pick_e(a);
        void'(submit("reset", a, e, waterfall_snr(a, e), 0, RntiOne, ExpectAny));
      end

      // Reset while loading, while decoding, or with a result waiting
      case (target)
        0: while (!loading && waited++ < watchdog_limit) @(posedge clk);
        1: while (!busy && waited++ < watchdog_limit) @(posedge clk);
        default: while (!result_valid && waited++ < watchdog_limit) @(posedge clk);
      endcase
      repeat (rng.range(0, 40)) @(posedge clk);
      if (loading) landed[0]++;
      if (busy) landed[1]++;
      if (result_valid) landed[2]++;

      reset_cycles_requested = rng.range(1, 5);
      while (reset_cycles_requested > 0) @(posedge clk);
    end

    // Jobs after the last reset run to the end
    for (int j = 0; j < 4; j++) begin
      int a = rng.range(A_MIN, A_MAX);
      void'(submit("after reset", a, pick_e(a), 0.0, JobNoiseless, RntiOne, ExpectDetect));
    end
    drain();

    $display(
        "tb_core: %0d resets, %0d while loading, %0d while decoding, %0d with a result waiting, %0d loads in the first cycle after reset",
        resets, landed[0], landed[1], landed[2], loads_after_reset);
    if (loads_after_reset == 0) fail(null, "no load started in the first cycle after reset");
    foreach (landed[k]) begin
      if (landed[k] == 0) fail(null, $sformatf("no reset landed in state %0d", k));
    end
  endtask

  // ==========================================================================
  // Cycle counts
  // ==========================================================================

  // Decode cycles of one decode alone (busy_o high) and start to start over
  // eight decodes back to back, beside the model's cost counts. The budget is
  // the architecture's estimate for A = 140 at N = 512. A miss is printed, and
  // only a functional mismatch fails.
  localparam int DecodeBudget = 500;

  // A noise-only case is drawn again until the model ends it before its last
  // leaf, so the early end shows in the cycles
  function automatic core_case cycle_case(int a, int e, bit noise);
    core_case c = null;
    int tries = 0;
    do begin
      if (c != null) c.dispose();
      c = make_case(
          "cycles",
          a,
          e,
          noise ? -4.0 : 0.0,
          noise ? JobNoiseOnly : JobNoiseless,
          RntiFour,
          noise ? ExpectEarly : ExpectDetect
      );
      tries++;
    end while (noise && c.rounds == c.walk_rounds && tries < 64);
    if (noise && c.rounds == c.walk_rounds) fail(c, "no noise-only seed ends before the last leaf");
    enqueue(c);
    return c;
  endfunction

  task automatic run_cycles();
    int payloads[$] = '{40, 100, 140, 140};
    int sizes[$] = '{1024, 512, 2048, 2048};

    $display(
        "core-cycles:   A     E    N  input       decode(busy)  start-to-start  model steps  step cycles  rounds  walk rounds  RTL rounds  budget  verdict");

    foreach (payloads[i]) begin
      bit noise = i == 3;
      core_case single;
      core_case stream[$];
      string busy_text;
      string budget_text = "-";
      string verdict = "-";
      real interval;
      int steps;
      int step_cycles;

      // One decode alone
      single = cycle_case(payloads[i], sizes[i], noise);
      if (single.n != N_MAX) fail(single, "cycle case is not at N = 512");
      steps = bng_dpi_dec_node_steps(single.dec);
      step_cycles = bng_dpi_dec_step_cycles(single.dec);
      drain();
      repeat (8) @(posedge clk);
      busy_text = "-";
      if (busy_fall_cycle > busy_rise_cycle && busy_rise_cycle > single.load_done_cycle) begin
        busy_text = $sformatf("%0d", busy_fall_cycle - busy_rise_cycle);
      end

      // Eight decodes back to back
      for (int j = 0; j < 8; j++) stream.push_back(cycle_case(payloads[i], sizes[i], noise));
      drain();
      interval = real'(stream[7].offer_cycle - stream[1].offer_cycle) / 6.0;

      if (payloads[i] == A_MAX && !noise) begin
        budget_text = $sformatf("%0d", DecodeBudget);
        verdict = (interval <= real'(DecodeBudget)) ? "MET" : "MISS";
      end

      $display(
          "core-cycles: %3d  %4d  %3d  %-10s  %12s  %14.1f  %11d  %11d  %6d  %11d  %10d  %6s  %s",
          payloads[i], sizes[i], single.n, noise ? "noise only" : "noiseless", busy_text, interval,
          steps, step_cycles, single.rounds, single.walk_rounds, single.rounds_seen, budget_text,
          verdict);
    end
  endtask

  // ==========================================================================
  // Sweep mode for the BLER and false-alarm runs
  // ==========================================================================

  // Frame f is the model's job for seed first_seed + f
  task automatic run_sweep();
    int a = plusarg_int("a", 40);
    int e = plusarg_int("e", 1024);
    int frames = plusarg_int("frames", 100);
    int first_seed = plusarg_int("first_seed", 1);
    int flags = plusarg_int("flags", 0);
    real snr = plusarg_real("snr", waterfall_snr(a, e));
    string table_kind = plusarg_string("rntis", "one");
    rnti_kind_e kind = (table_kind == "four") ? RntiFour : RntiOne;

    core_case::forced_rnti = plusarg_int("rnti", -1);

    for (int f = 0; f < frames; f++) begin
      core_case c = new("sweep", a, e, first_seed + f, snr, flags, kind, ExpectAny);
      if (!c.create(rng)) fail(c, "the model refused the sweep job");
      load_queue.push_back(c);
      submitted++;
      while (load_queue.size() > 4) @(posedge clk);
    end
    drain();
    $display(
        "sweep: A=%0d E=%0d snr=%.2f flags=%0d rntis=%s frames=%0d block_errors=%0d detections=%0d",
        a, e, snr, flags, table_kind, frames, counts.block_errors, counts.detections);
  endtask

  // Frames of a vector file written by the model's encode command. The file
  // holds a 64-byte header of little-endian fields, then per frame A payload
  // bytes, E stream LLRs and E unquantized LLRs as doubles.
  function automatic int unsigned header_word(byte unsigned header[64], int at);
    return {header[at+3], header[at+2], header[at+1], header[at]};
  endfunction

  function automatic int read_byte(int fd);
    int value = $fgetc(fd);
    if (value < 0) fail(null, "vector file ends inside a frame");
    return value;
  endfunction

  task automatic run_vectors();
    string        path = plusarg_string("vectors", "");
    byte unsigned header                               [64];
    int           fd;
    int           a;
    int           e;
    int           frames;
    string        rnti_list;

    fd = $fopen(path, "rb");
    if (fd == 0) fail(null, $sformatf("cannot open vector file '%s'", path));
    foreach (header[i]) header[i] = 8'(read_byte(fd));
    if (header[0] != "B" || header[1] != "N" || header[2] != "G" || header[3] != "V") begin
      fail(null, $sformatf("%s is not a vector file", path));
    end
    if (header_word(header, 4) != 1) fail(null, "unsupported vector file version");

    a = int'(header_word(header, 8));
    e = int'(header_word(header, 12));
    frames = int'(header_word(header, 24));
    frames = plusarg_int("frames", frames);
    core_case::forced_rnti = int'(header_word(header, 16));

    // The model's statistics runs decode with the transmitted RNTI alone, or
    // with the false-alarm table, so the RTL column takes the same table
    rnti_list = plusarg_string("rnti_table", $sformatf("%04h", core_case::forced_rnti));
    core_case::given_table.delete();
    if ((rnti_list.len() + 1) % 5 != 0) begin
      fail(null, $sformatf("+rnti_table=%s is not a list of 4-digit hex RNTIs", rnti_list));
    end
    for (int at = 0; at < rnti_list.len(); at += 5) begin
      int value;
      bit joined = (at + 4 >= rnti_list.len()) || (rnti_list[at+4] == ",");
      if ($sscanf(rnti_list.substr(at, at + 3), "%h", value) != 1 || !joined) begin
        fail(null, $sformatf("+rnti_table=%s is not a list of 4-digit hex RNTIs", rnti_list));
      end
      core_case::given_table.push_back(value);
    end

    for (int f = 0; f < frames; f++) begin
      core_case c = new(
          "vectors", a, e, f, 0.0, int'(header_word(header, 20)), RntiGiven, ExpectAny
      );
      bit payload[$];
      int store[$];

      for (int i = 0; i < a; i++) payload.push_back(read_byte(fd) != 0);

      // Ingress saturation of the stream LLRs to the stored range
      for (int i = 0; i < e; i++) begin
        int value = int'(signed'(8'(read_byte(fd))));
        if (value > STORE_LLR_MAX) value = STORE_LLR_MAX;
        if (value < -STORE_LLR_MAX) value = -STORE_LLR_MAX;
        store.push_back(value);
      end
      if ($fseek(fd, 8 * e, 1) != 0) fail(null, "vector file ends inside a frame");

      if (!c.create_stored(rng, store, payload)) fail(c, "the model refused the vector job");
      load_queue.push_back(c);
      submitted++;
      while (load_queue.size() > 4) @(posedge clk);
    end
    $fclose(fd);
    drain();
    $display("vectors: file=%s A=%0d E=%0d frames=%0d block_errors=%0d detections=%0d", path, a, e,
             frames, counts.block_errors, counts.detections);
  endtask

  // ==========================================================================
  // Frame counts against the model's
  // ==========================================================================

  function automatic frame_counts_t model_counts(chandle handle);
    frame_counts_t value;
    value.frames           = bng_dpi_counts_frames(handle);
    value.block_errors     = bng_dpi_counts_block_errors(handle);
    value.false_detections = bng_dpi_counts_false_detections(handle);
    value.detections       = bng_dpi_counts_detections(handle);
    value.early_ends       = bng_dpi_counts_early_ends(handle);
    return value;
  endfunction

  function automatic string counts_text(frame_counts_t value);
    return $sformatf(
        "%0d frames, %0d block errors, %0d false detections, %0d detections, %0d early",
        value.frames,
        value.block_errors,
        value.false_detections,
        value.detections,
        value.early_ends
    );
  endfunction

  // Payload bits a_0 first, one character each
  function automatic bit parse_bits(string text, int a, output bit [DpiPayloadMax-1:0] bits);
    bits = '0;
    if (text.len() != a) return 0;
    for (int i = 0; i < a; i++) begin
      if (text[i] != "0" && text[i] != "1") return 0;
      bits[i] = text[i] == "1";
    end
    return 1;
  endfunction

  // Block error, false detection and detection added by one outcome. Frames
  // and early ends are compared in the totals.
  // verilator lint_off UNUSEDSIGNAL
  function automatic string added_text(frame_counts_t later, frame_counts_t earlier);
    return $sformatf(
        "%0d %0d %0d",
        later.block_errors - earlier.block_errors,
        later.false_detections - earlier.false_detections,
        later.detections - earlier.detections
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Each line of the case file is one decode outcome and the block error,
  // false detection and detection it must add. It is counted by
  // core_case::count and by the model's counting code, and no decode runs.
  task automatic run_count();
    string         path = plusarg_string("cases", "dv/tests/cases/frame_counts.txt");
    int            fd;
    int            line_number;
    chandle        model;
    frame_counts_t model_before;
    frame_counts_t model_after;
    frame_counts_t bench_before;

    if (DpiPayloadMax != int'(A_MAX)) fail(null, "DPI payload width differs from A_MAX");
    fd = $fopen(path, "r");
    if (fd == 0) fail(null, $sformatf("cannot open case file '%s'", path));
    model = bng_dpi_counts_new();
    counts = '0;
    line_number = 0;

    forever begin
      string                            line;
      string                            where;
      string                            outcome;
      string                            sent_payload_text;
      string                            seen_payload_text;
      string                            expected;
      int                               fields;
      int                               a;
      int                               noise_only;
      int                               rnti_tx;
      int                               detected;
      int                               early;
      int                               rnti;
      int                               expect_error;
      int                               expect_false;
      int                               expect_detection;
      bit                               valid;
      bit           [DpiPayloadMax-1:0] sent;
      bit           [DpiPayloadMax-1:0] seen_bits;
      core_result_t                     seen;
      core_case                         c;

      if ($fgets(line, fd) == 0) break;
      line_number++;
      where = $sformatf("%s line %0d", path, line_number);
      if ($sscanf(line, "%s", outcome) != 1 || outcome[0] == "#") continue;

      // Outcome and its expected counts
      fields = $sscanf(
          line,
          "%s %d %d %h %s %d %d %h %s %d %d %d",
          outcome,
          a,
          noise_only,
          rnti_tx,
          sent_payload_text,
          detected,
          early,
          rnti,
          seen_payload_text,
          expect_error,
          expect_false,
          expect_detection
      );
      if (fields != 12) fail(null, $sformatf("%s: %0d fields, 12 expected", where, fields));
      valid = a >= 1 && a <= int'(A_MAX);
      valid &= parse_bits(sent_payload_text, a, sent);
      valid &= parse_bits(seen_payload_text, a, seen_bits);
      if (!valid) fail(null, $sformatf("%s: A or a payload is not valid", where));
      expected = $sformatf("%0d %0d %0d", expect_error, expect_false, expect_detection);

      // Seen bits at and above A differ from the sent ones and must not count
      for (int i = a; i < DpiPayloadMax; i++) seen_bits[i] = 1'b1;

      // Case and result as the RTL column builds them
      c = new(
          "count",
          a,
          0,
          line_number,
          0.0,
          (noise_only != 0) ? JobNoiseOnly : 0,
          RntiGiven,
          ExpectAny
      );
      c.rnti_tx = rnti_tx;
      for (int i = 0; i < a; i++) c.sent_payload.push_back(sent[i]);
      seen          = '0;
      seen.detected = detected != 0;
      seen.early    = early != 0;
      seen.rnti     = RNTI_W'(rnti);
      seen.payload  = A_MAX'(seen_bits);

      // Both counters
      model_before  = model_counts(model);
      bench_before  = counts;
      c.count(seen, counts);
      bng_dpi_counts_add(model, a, noise_only, rnti_tx, sent, detected, early, rnti, seen_bits);
      model_after = model_counts(model);

      if (added_text(counts, bench_before) != expected) begin
        fail(null, $sformatf(
             "%s: %s adds %s in the testbench, %s expected",
             where,
             outcome,
             added_text(
                 counts, bench_before
             ),
             expected
             ));
      end
      if (added_text(model_after, model_before) != expected) begin
        fail(null, $sformatf(
             "%s: %s adds %s in the model, %s expected",
             where,
             outcome,
             added_text(
                 model_after, model_before
             ),
             expected
             ));
      end
      if (model_after != counts) begin
        fail(null, $sformatf(
             "%s: testbench counts %s, model counts %s",
             where,
             counts_text(
                 counts
             ),
             counts_text(
                 model_after
             )
             ));
      end
      $display("count: %-16s adds %s", outcome, expected);
    end

    $fclose(fd);
    bng_dpi_counts_free(model);
    if (counts.frames == 0) fail(null, $sformatf("%s holds no outcome", path));
    $display("count: testbench and model both give %s", counts_text(counts));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : main
    test_name      = plusarg_string("test", "random");
    seed           = plusarg_int("seed", 1);
    watchdog_limit = plusarg_int("watchdog", 20000);
    job_count      = plusarg_int("jobs", 40);
    ready_percent  = plusarg_int("ready_percent", 70);
    stall_percent  = plusarg_int("stall_percent", 2);
    stall_max      = plusarg_int("stall_max", 200);
    gap_percent    = plusarg_int("gap_percent", 20);
    gap_max        = plusarg_int("gap_max", 4);
    idle_noise     = 1'b1;
    rng            = new(longint'(seed));
    traffic        = new(longint'(seed) + 64'd1000003);
    credits        = ChanCredits;
    started        = 1'b0;

    drive_idle();
    u_clock.reset(8);
    started = 1'b1;

    case (test_name)
      "random":    run_random();
      "corners":   run_corners();
      "noiseless": run_noiseless();
      "early":     run_early();
      "leaves":    run_leaves();
      "dr4":       run_dr4();
      "lag": begin
        gap_percent   = 0;
        ready_percent = 100;
        stall_percent = 0;
        run_lag();
      end
      "b2b": begin
        stall_percent = plusarg_int("stall_percent", 20);
        stall_max     = plusarg_int("stall_max", 3000);
        run_back_to_back();
        drain();

        // A result waiting, a decode held at its final choice and a loaded buffer
        if (most_outstanding < 3) begin
          fail(null, $sformatf(
               "at most %0d jobs were in the core at once, 3 needed", most_outstanding));
        end
      end
      "reset": begin
        stall_percent = plusarg_int("stall_percent", 20);
        stall_max     = plusarg_int("stall_max", 300);
        run_reset();
      end
      "cycles": begin
        ready_percent = 100;
        stall_percent = 0;
        gap_percent   = 0;
        run_cycles();
      end
      // Statistical runs drive plain idle cycles, to save simulation time
      "sweep": begin
        ready_percent = 100;
        stall_percent = 0;
        gap_percent   = 0;
        idle_noise    = 1'b0;
        run_sweep();
      end
      "vectors": begin
        ready_percent = 100;
        stall_percent = 0;
        gap_percent   = 0;
        idle_noise    = 1'b0;
        run_vectors();
      end
      "count":     run_count();
      default:     fail(null, $sformatf("unknown test %s", test_name));
    endcase

    // The count test runs no decode, so the decode checks do not apply
    if (test_name == "count") begin
      $display("tb_core: PASS test count seed %0d: %0d outcomes, counts equal to the model's",
               seed, counts.frames);
    end else begin
      drain();
      if (submitted == 0 || checked + dropped != submitted) begin
        fail(null, $sformatf(
             "%0d decodes submitted, %0d checked, %0d dropped by reset", submitted, checked, dropped
             ));
      end
      if (rounds_checked == 0) fail(null, "no selection round was compared");
      $display(
          "tb_core: PASS test %s seed %0d: %0d decodes, %0d detections, %0d early, %0d rounds, %0d dropped by reset",
          test_name, seed, checked, counts.detections, counts.early_ends, rounds_checked, dropped);
    end
    $finish;
  end

endmodule

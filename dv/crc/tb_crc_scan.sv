// ============================================================================
// tb_crc_scan.sv : scan-build core against the model's residue RNTI
// ============================================================================

module tb_crc_scan;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_dpi_pkg::*;
  import bng_tb_pkg::*;

  localparam int unsigned ChanCredits = 2;

  // ==========================================================================
  // Clock, reset and core
  // ==========================================================================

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
      .Build (BUILD_SCAN),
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

  // The selection trace is checked by the ue core testbench
  logic unused_trace;

  assign unused_trace = ^{busy, trace_valid, trace_sel, trace_metrics};

  // ==========================================================================
  // Jobs and expectations
  // ==========================================================================

  typedef struct {
    string     group;
    int        a;
    int        e;
    int        n;
    int        rnti_tx;
    bit        noiseless;
    chandle    job;
    chandle    dec;
    core_job_t descriptor;
    bit        detected;
    bit        early;
    int        margin;
    int        rnti;
  } scan_job_t;

  scan_job_t pending      [$];
  bng_rng    rng;
  int        seed;
  int        job_count;
  int        credits;
  int        checked;
  int        passed_count;
  int        filtered;
  int        early_count;
  longint    cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(scan_job_t j, string what);
    $display("tb_crc_scan: FAIL job %s A=%0d E=%0d threshold=%0d: %s", j.group, j.a, j.e,
             j.descriptor.job.threshold, what);
    $fatal(1, "tb_crc_scan: %s", what);
  endfunction

  // Threshold near the model's margin, so both sides of the compare are hit
  function automatic int pick_threshold(int margin);
    int draw = rng.range(0, 99);
    int limit = (1 << (MARGIN_W - 1)) - 1;
    if (margin >= 0 && draw < 35) return margin;
    if (margin >= 0 && margin < limit && draw < 70) return margin + 1;
    if (margin > 0 && draw < 80) return margin - 1;
    if (draw < 90) return 0;
    return rng.range(0, limit);
  endfunction

  function automatic scan_job_t make_job(string group, int a, int e, real snr_db, int flags);
    scan_job_t                j;
    job_t                     d;
    logic      [MARGIN_W-2:0] threshold;

    j.group = group;
    j.a = a;
    j.e = e;
    j.rnti_tx = rng.range(1, 65535);
    j.noiseless = (flags & JobNoiseless) != 0;
    j.job = bng_dpi_job_new(a, e, j.rnti_tx, int'(rng.next32() & 32'h7FFF_FFFF), snr_db, flags);
    if (j.job == null) $fatal(1, "tb_crc_scan: the model refused A=%0d E=%0d", a, e);
    j.n = 1 << bng_dpi_job_n_log2(j.job);

    j.dec = bng_dpi_decode(j.job, 0, 0, 0, 0, 0, 1);
    j.detected = bng_dpi_dec_detected(j.dec) != 0;
    j.early = bng_dpi_dec_early(j.dec) != 0;
    j.margin = j.detected ? bng_dpi_dec_margin(j.dec) : 0;
    j.rnti = j.detected ? bng_dpi_dec_rnti(j.dec) : 0;
    threshold = (MARGIN_W - 1)'(pick_threshold(j.margin));

    d = '0;
    d.occasion = OCC_W'(rng.next32());
    d.cand = CAND_W'(rng.range(0, SCAN_JOBS - 1));
    d.al_log2 = AL_LOG2_W'(rng.range(0, NUM_AL - 1));
    d.first_cce = CCE_W'(rng.next32());
    d.size_idx = SIZE_IDX_W'(rng.next32());
    d.a = A_W'(a);
    d.e = E_W'(e);
    // The scan build reads no RNTI register, so the table is random
    d.rntis.valid = NUM_RNTI'(rng.next32());
    d.rntis.value = {
      RNTI_W'(rng.next32()), RNTI_W'(rng.next32()), RNTI_W'(rng.next32()), RNTI_W'(rng.next32())
    };
    d.threshold = threshold;
    j.descriptor.job = d;
    j.descriptor.code.n_log2 = LOG_N_W'(bng_dpi_job_n_log2(j.job));
    j.descriptor.code.k = K_W'(bng_dpi_job_k(j.job));
    j.descriptor.code.mode = rm_mode_e'(bng_dpi_job_mode(j.job));
    return j;
  endfunction

  // ==========================================================================
  // Result check
  // ==========================================================================

  // The filter rule is the specification's: reported when the margin is at
  // least SCAN_THRESHOLD
  task automatic check(scan_job_t j);
    bit expect_detect = j.detected && (j.margin >= int'(j.descriptor.job.threshold));

    if (result.job !== j.descriptor.job) fail(j, "job descriptor changed");
    if (result.early !== j.early) begin
      fail(j, $sformatf("early expected %0d seen %0d", j.early, result.early));
    end
    if (result.detected !== expect_detect) begin
      fail(j, $sformatf(
           "detected expected %0d seen %0d (model margin %0d)",
           expect_detect,
           result.detected,
           j.margin
           ));
    end
    if (result.rnti_slot !== '0) fail(j, "rnti_slot is not 0");

    if (expect_detect) begin
      if (int'(result.rnti) != j.rnti) begin
        fail(j, $sformatf("rnti expected %04h seen %04h", j.rnti, result.rnti));
      end
      if (int'(result.margin) != j.margin) begin
        fail(j, $sformatf("margin expected %0d seen %0d", j.margin, int'(result.margin)));
      end
      for (int i = 0; i < A_MAX; i++) begin
        int expected = (i < j.a) ? bng_dpi_dec_payload_bit(j.dec, i) : 0;
        if (int'(result.payload[i]) != expected) begin
          fail(j, $sformatf("payload bit %0d expected %0d seen %0d", i, expected, result.payload[i]
               ));
        end
      end
      if (j.noiseless && j.rnti != j.rnti_tx) begin
        fail(j, $sformatf("noiseless frame: model rnti %04h, transmitted %04h", j.rnti, j.rnti_tx));
      end
      passed_count++;
    end else begin
      if (result.margin !== '0 || result.rnti !== '0 || result.payload !== '0) begin
        fail(j, "a result without a detection carries a margin, RNTI or payload");
      end
      if (j.detected) filtered++;
    end
    if (j.early) early_count++;
    checked++;
  endtask

  initial begin : result_monitor
    result_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_ni && result_valid && result_ready) begin
        scan_job_t j;
        if (pending.size() == 0) $fatal(1, "tb_crc_scan: result with no job in the core");
        j = pending.pop_front();
        check(j);
        bng_dpi_dec_free(j.dec);
        bng_dpi_job_free(j.job);
      end
      @(posedge clk);
      result_ready <= rng.chance(70);
    end
  end

  initial begin : watchdog
    automatic longint last_cycle = 0;
    automatic int     last_checked = 0;
    forever begin
      @(negedge clk);
      if (checked != last_checked || pending.size() == 0) begin
        last_checked = checked;
        last_cycle   = cycle;
      end else if (cycle - last_cycle > 20000) begin
        fail(pending[0], "no result within 20000 cycles");
      end
    end
  end

  initial begin : credit_monitor
    forever begin
      @(negedge clk);
      if (rst_ni && chan_release) credits++;
    end
  end

  // ==========================================================================
  // Load driver
  // ==========================================================================

  // Every load input is written once per cycle, from this task only
  task automatic drive(logic start, core_job_t job, logic write, logic [CHAN_ADDR_W-1:0] word,
                       chan_word_t data, logic done, logic [N_MAX-1:0] mask);
    load_start <= start;
    load_job   <= job;
    chan_we    <= write;
    chan_addr  <= word;
    chan_data  <= data;
    load_done  <= done;
    frozen     <= mask;
  endtask

  task automatic drive_idle();
    drive(1'b0, '0, 1'b0, '0, '0, 1'b0, '0);
  endtask

  // Called after a clock edge, with nothing driven yet in this cycle
  task automatic load(scan_job_t j);
    logic [N_MAX-1:0] mask;

    if (credits == 0) begin
      drive_idle();
      while (credits == 0) @(posedge clk);
    end
    credits--;
    pending.push_back(j);

    drive(1'b1, j.descriptor, 1'b0, '0, '0, 1'b0, '0);
    for (int word = 0; word < j.n / CHAN_LLRS; word++) begin
      chan_word_t value;
      for (int i = 0; i < CHAN_LLRS; i++) begin
        value[i] = LLR_W'(bng_dpi_job_chan_llr(j.job, CHAN_LLRS * word + i));
      end
      @(posedge clk);
      drive(1'b0, '0, 1'b1, CHAN_ADDR_W'(word), value, 1'b0, '0);
    end

    for (int i = 0; i < N_MAX; i++) begin
      mask[i] = (i < j.n) && (bng_dpi_job_frozen(j.job, i) != 0);
    end
    @(posedge clk);
    drive(1'b0, '0, 1'b0, '0, '0, 1'b1, mask);
    @(posedge clk);
  endtask

  function automatic int pick_e(int a);
    int k = a + CRC_LEN;
    int sizes[$];
    for (int al = 1; al <= 16; al *= 2) if (108 * al >= k) sizes.push_back(108 * al);
    if (rng.chance(50)) return rng.pick(sizes);
    return rng.range((k > 32) ? k : 32, E_MAX);
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : main
    seed      = plusarg_int("seed", 1);
    job_count = plusarg_int("jobs", 150);
    rng       = new(longint'(seed));
    credits   = ChanCredits;

    drive_idle();
    u_clock.reset(8);

    // Noiseless frames at both payload ends first
    for (int i = 0; i < job_count; i++) begin
      automatic int a = (i < 4) ? ((i % 2 == 0) ? A_MIN : A_MAX) : rng.range(A_MIN, A_MAX);
      automatic int e = pick_e(a);
      automatic real snr = 2.0 + 10.0 * $log10(2.0 * real'(a) / real'(e)) + rng.uniform(-1.5, 1.5);
      automatic int kind = rng.range(0, 9);
      scan_job_t j;
      if (i < 4 || kind < 3) j = make_job("noiseless", a, e, 0.0, JobNoiseless);
      else if (kind < 5) j = make_job("noise only", a, e, snr, JobNoiseOnly);
      else j = make_job("noisy", a, e, snr, 0);
      load(j);
    end

    drive_idle();
    while (pending.size() > 0) @(posedge clk);
    if (checked != job_count || passed_count == 0 || filtered == 0) begin
      $fatal(1, "tb_crc_scan: %0d checked of %0d, %0d reported, %0d filtered", checked, job_count,
             passed_count, filtered);
    end
    $display(
        "tb_crc_scan: PASS seed %0d: %0d decodes, %0d reported, %0d below threshold, %0d early",
        seed, checked, passed_count, filtered, early_count);
    $finish;
  end

endmodule

// ============================================================================
// tb_ratrec.sv : ingress and rate recovery against the reference model
// ============================================================================

module tb_ratrec;

  import bng_pkg::*;
  import bng_tb_pkg::*;
  import bng_dpi_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================

  // The monitors read the reset synchronously while the units use it as an
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  logic clk;
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  logic                                                          s_tvalid;
  logic                                                          s_tready;
  logic        [WORD_LLRS*STREAM_LLR_W-1:0]                      s_tdata;
  logic        [             WORD_LLRS-1:0]                      s_tkeep;
  logic                                                          s_tlast;
  logic        [                       1:0]                      s_tuser;
  logic        [              NUM_BUFS-1:0]                      owned;
  logic        [              NUM_BUFS-1:0]                      valid_clear;
  logic        [              NUM_BUFS-1:0]                      buf_valid;
  logic        [              NUM_BUFS-1:0]                      filling;
  logic        [              NUM_BUFS-1:0]                      fill_start;
  logic        [              NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len;
  logic        [              NUM_BUFS-1:0]                      fill_done;
  logic                                                          overflow;
  logic                                                          dropped;
  logic                                                          abandoned;
  logic                                                          store_rd;
  logic                                                          store_rd_buffer;
  logic        [          STORE_ADDR_W-1:0]                      store_rd_addr;
  store_word_t                                                   store_rd_data;

  logic                                                          job_valid;
  job_t                                                          job;
  logic                                                          job_ready;
  logic        [              NUM_BUFS-1:0]                      reading;
  logic                                                          rr_idle;
  logic        [             NUM_CORES-1:0]                      load_start;
  core_job_t                                                     load_job;
  logic        [             NUM_CORES-1:0]                      chan_we;
  logic        [           CHAN_ADDR_W-1:0]                      chan_addr;
  chan_word_t                                                    chan_data;
  logic        [             NUM_CORES-1:0]                      load_done;
  logic        [                 N_MAX-1:0]                      frozen;

  bng_ingress u_ingress (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axis_tvalid_i  (s_tvalid),
      .s_axis_tready_o  (s_tready),
      .s_axis_tdata_i   (s_tdata),
      .s_axis_tkeep_i   (s_tkeep),
      .s_axis_tlast_i   (s_tlast),
      .s_axis_tuser_i   (s_tuser),
      .owned_i          (owned),
      .valid_clear_i    (valid_clear),
      .valid_o          (buf_valid),
      .filling_o        (filling),
      .fill_start_o     (fill_start),
      .fill_len_o       (fill_len),
      .fill_done_o      (fill_done),
      .overflow_o       (overflow),
      .dropped_o        (dropped),
      .abandoned_o      (abandoned),
      .store_rd_i       (store_rd),
      .store_rd_buffer_i(store_rd_buffer),
      .store_rd_addr_i  (store_rd_addr),
      .store_rd_data_o  (store_rd_data)
  );

  bng_ratrec u_ratrec (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_i            (job),
      .job_ready_o      (job_ready),
      .rr_reading_o     (reading),
      .rr_idle_o        (rr_idle),
      .store_rd_o       (store_rd),
      .store_rd_buffer_o(store_rd_buffer),
      .store_rd_addr_o  (store_rd_addr),
      .store_rd_data_i  (store_rd_data),
      .load_start_o     (load_start),
      .load_job_o       (load_job),
      .chan_we_o        (chan_we),
      .chan_addr_o      (chan_addr),
      .chan_data_o      (chan_data),
      .load_done_o      (load_done),
      .frozen_o         (frozen)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  // Fields are written and read through handles, which lint does not follow
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  class job_rec;
    chandle handle;
    int     id;
    int     a;
    int     e;
    int     llr_start;
    int     buffer;
    int     core;
    int     kind;
    int     n;
    int     accepted;
    int     started;
    int     done;
  endclass
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

  bng_rng rng;
  int     cycle;
  int     errors;
  int     checked;
  job_rec jobs            [int];
  int     next_id;
  int     pulse_dropped;
  int     pulse_overflow;
  int     pulse_abandoned;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("tb_ratrec: FAIL at cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      pulse_dropped   <= pulse_dropped + int'(dropped);
      pulse_overflow  <= pulse_overflow + int'(overflow);
      pulse_abandoned <= pulse_abandoned + int'(abandoned);
    end
  end

  // Stored job on a fresh handle: kind 0 is a model frame with noise, kind 1
  // a saturated model frame, kind 2 stored LLRs drawn here in [-31, +31]
  function automatic job_rec make_job(int a, int e, int kind);
    job_rec rec = new();
    rec.a    = a;
    rec.e    = e;
    rec.kind = kind;
    rec.id   = next_id++;
    case (kind)
      0:
      rec.handle = bng_dpi_job_new(a, e, rng.range(1, 65535), rng.range(0, 1 << 30),
                                   rng.uniform(-4.0, 6.0), 0);
      1:
      rec.handle =
          bng_dpi_job_new(a, e, rng.range(1, 65535), rng.range(0, 1 << 30), 0.0, JobSaturated);
      default: begin
        rec.handle = bng_dpi_job_empty(a, e);
        if (rec.handle != null) begin
          for (int i = 0; i < e; i++) begin
            int value = rng.chance(30) ? (rng.chance(50) ? 31 : -31) : rng.range(-31, 31);
            bng_dpi_job_set_store_llr(rec.handle, i, value);
          end
          bng_dpi_job_recover(rec.handle);
        end
      end
    endcase
    if (rec.handle == null) $fatal(1, "tb_ratrec: model refused A=%0d E=%0d", a, e);
    rec.n = 1 << bng_dpi_job_n_log2(rec.handle);
    jobs[rec.id] = rec;
    return rec;
  endfunction

  // Stream LLR of the job's k-th bit, 8-bit
  function automatic int stream_value(job_rec rec, int k);
    if (rec.kind == 2) return bng_dpi_job_store_llr(rec.handle, k);
    return bng_dpi_job_stream_llr(rec.handle, k);
  endfunction

  // Any A, and an E from K to E_MAX with the small ones more likely
  function automatic void random_code(output int a, output int e);
    a = rng.range(A_MIN, A_MAX);
    case (rng.range(
        0, 3
    ))
      0: e = rng.range(a + CRC_LEN, a + CRC_LEN + 64);
      1: e = rng.range(a + CRC_LEN, 600);
      2: e = rng.pick('{108, 216, 432, 864, 1728, 512, 1024, 2048});
      default: e = rng.range(a + CRC_LEN, E_MAX);
    endcase
    if (e < a + CRC_LEN) e = a + CRC_LEN;
  endfunction

  // Random codes for a number of fills, a list of (A, E) per fill
  function automatic void random_codes(int fills, int per_fill, ref int codes[$][$][2]);
    codes.delete();
    for (int f = 0; f < fills; f++) begin
      int list[$][2];
      for (int i = 0; i < per_fill; i++) begin
        int a;
        int e;
        random_code(a, e);
        list.push_back('{a, e});
      end
      codes.push_back(list);
    end
  endfunction

  // ==========================================================================
  // Stream source
  // ==========================================================================

  // Handshakes are sampled at the falling edge, returning on the rising
  // edge that completes the transfer
  task automatic wait_handshake(bit on_stream);
    bit seen;
    do begin
      if (!clk) @(posedge clk);
      @(negedge clk);
      seen = on_stream ? s_tready : job_ready;
      @(posedge clk);
    end while (!seen);
  endtask

  // Drivers change inputs just after a rising edge. After a check at the
  // falling edge they wait for the next one.
  task automatic align();
    if (!clk) @(posedge clk);
  endtask

  // State after the last rising edge
  task automatic settle();
    @(negedge clk);
  endtask

  bit trace_beats;
  initial trace_beats = plusarg_int("trace", 0) != 0;

  int image[2][STORE_LLRS];
  int gap_percent;

  task automatic send_beat(logic [63:0] data, logic [7:0] keep, bit last, bit first, bit buffer);
    align();
    while (rng.chance(
        gap_percent
    )) begin
      s_tvalid <= 1'b0;
      @(posedge clk);
    end
    s_tvalid <= 1'b1;
    s_tdata  <= data;
    s_tkeep  <= keep;
    s_tlast  <= last;
    s_tuser  <= {1'(buffer), first};
    wait_handshake(1'b1);
  endtask

  // Two nonblocking writes of one signal in one time step are not resolved
  // in order by this simulator, so valid is dropped only when idle
  task automatic stream_idle();
    s_tvalid <= 1'b0;
  endtask

  task automatic send_one(logic [63:0] data, logic [7:0] keep, bit last, bit first, bit buffer);
    send_beat(data, keep, last, first, buffer);
    stream_idle();
  endtask

  // Sends llrs LLRs of image slot from LLR 0, TKEEP on the last beat
  task automatic send_fill(bit slot, bit buffer, int llrs);
    int beats = (llrs + WORD_LLRS - 1) / WORD_LLRS;
    for (int b = 0; b < beats; b++) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      keep = '0;
      for (int j = 0; j < WORD_LLRS; j++) begin
        int i = b * WORD_LLRS + j;
        data[8*j+:8] = (i < llrs) ? 8'(image[slot][i]) : 8'(rng.range(-128, 127));
        keep[j] = (i < llrs);
      end
      send_beat(data, keep, b == beats - 1, b == 0, buffer);
    end
    stream_idle();
  endtask

  // ==========================================================================
  // Job source and scheduler stand-in
  // ==========================================================================

  int job_gap_percent;

  task automatic issue(job_rec rec);
    job_t value;
    align();
    while (rng.chance(
        job_gap_percent
    )) begin
      job_valid <= 1'b0;
      @(posedge clk);
    end
    value           = '0;
    value.occasion  = OCC_W'(rec.id);
    value.a         = A_W'(rec.a);
    value.e         = E_W'(rec.e);
    value.llr_start = STORE_LLR_IDX_W'(rec.llr_start);
    value.buffer    = 1'(rec.buffer);
    value.core      = CORE_W'(rec.core);
    value.cand      = CAND_W'(rng.range(0, 95));
    value.merged    = NUM_CAND'(rng.next64());
    value.rntis     = $bits(rnti_table_t)'({rng.next64(), rng.next32()});
    job_valid <= 1'b1;
    job       <= value;
    wait_handshake(1'b0);
    rec.accepted = cycle - 1;
  endtask

  // ==========================================================================
  // Load monitor
  // ==========================================================================

  job_rec                  loading   [NUM_CORES];
  bit     [CHAN_WORDS-1:0] written   [NUM_CORES];
  int                      chan_seen [NUM_CORES] [N_MAX];
  int                      jobs_done;

  function automatic void check_load(logic [CORE_W-1:0] c);
    job_rec rec = loading[c];
    int     n = rec.n;
    for (int i = 0; i < n; i++) begin
      int want = bng_dpi_job_chan_llr(rec.handle, i);
      if (chan_seen[c][i] != want) begin
        fail($sformatf(
             "job %0d A=%0d E=%0d N=%0d channel LLR %0d is %0d, model %0d",
             rec.id,
             rec.a,
             rec.e,
             n,
             i,
             chan_seen[c][i],
             want
             ));
        break;
      end
    end
    for (int i = 0; i < n; i++) begin
      int want = bng_dpi_job_frozen(rec.handle, i);
      if (int'(frozen[i]) != want) begin
        fail($sformatf(
             "job %0d A=%0d E=%0d N=%0d frozen bit %0d is %0d, model %0d",
             rec.id,
             rec.a,
             rec.e,
             n,
             i,
             frozen[i],
             want
             ));
        break;
      end
    end
    for (int a = 0; a < CHAN_WORDS; a++) begin
      if (written[c][a] != (a < n / CHAN_LLRS)) begin
        fail($sformatf("job %0d words written %h", rec.id, written[c]));
        break;
      end
    end
    checked++;
  endfunction

  bit last_read;
  bit last_read_buffer;

  // The monitor keeps its records in objects and arrays updated at once
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (load_start[c]) begin
          int id;
          id = int'(load_job.job.occasion);
          if (loading[c] != null) fail($sformatf("core %0d load_start during a load", c));
          if (!jobs.exists(id)) begin
            fail($sformatf("load_start for unknown job %0d", id));
          end else begin
            job_rec rec;
            rec = jobs[id];
            loading[c] = rec;
            written[c] = '0;
            rec.started = cycle;
            if (rec.core != c) fail($sformatf("job %0d loaded on core %0d", id, c));
            if (int'(load_job.code.n_log2) != bng_dpi_job_n_log2(
                    rec.handle
                ) || int'(load_job.code.k) != bng_dpi_job_k(
                    rec.handle
                ) || int'(load_job.code.mode) != bng_dpi_job_mode(
                    rec.handle
                )) begin
              fail($sformatf(
                   "job %0d code n=%0d k=%0d mode=%0d, model %0d %0d %0d",
                   id,
                   load_job.code.n_log2,
                   load_job.code.k,
                   load_job.code.mode,
                   bng_dpi_job_n_log2(
                       rec.handle
                   ),
                   bng_dpi_job_k(
                       rec.handle
                   ),
                   bng_dpi_job_mode(
                       rec.handle
                   )
                   ));
            end
            if (int'(load_job.job.a) != rec.a || int'(load_job.job.e) != rec.e ||
                int'(load_job.job.llr_start) != rec.llr_start) begin
              fail($sformatf("job %0d descriptor changed", id));
            end
          end
        end
        if (chan_we[c]) begin
          if (loading[c] == null) begin
            fail($sformatf("core %0d write outside a load", c));
          end else if (int'(chan_addr) >= loading[c].n / CHAN_LLRS) begin
            fail($sformatf("core %0d write to word %0d past N", c, chan_addr));
          end else if (written[c][chan_addr]) begin
            fail($sformatf("core %0d word %0d written twice", c, chan_addr));
          end else begin
            written[c][chan_addr] = 1'b1;
            for (int j = 0; j < CHAN_LLRS; j++) begin
              chan_seen[c][int'(chan_addr)*CHAN_LLRS+j] = int'(signed'(chan_data[j]));
            end
          end
        end
        if (load_done[c]) begin
          if (loading[c] == null) begin
            fail($sformatf("core %0d load_done outside a load", c));
          end else begin
            loading[c].done = cycle;
            check_load(CORE_W'(c));
            loading[c] = null;
            jobs_done++;
          end
        end
      end
      if (store_rd && !reading[store_rd_buffer]) fail("store read without rr_reading");
      if (last_read && !reading[last_read_buffer]) fail("rr_reading fell before the read returned");
      last_read        = store_rd;
      last_read_buffer = store_rd_buffer;
      if (fill_start != ((s_tvalid && s_tready && s_tuser[0]) ? 2'(1) << s_tuser[1] : 2'b00)) begin
        fail("fill_start does not match the accepted first beat");
      end
    end else begin
      last_read = 1'b0;
    end
  end
  // verilator lint_on BLKSEQ

  // ==========================================================================
  // Occasions
  // ==========================================================================

  typedef job_rec plan_t[$];

  mailbox #(plan_t) plans = new();
  int               planned;

  // Lays the listed codes out in one image slot at random offsets and
  // alignments, with random LLRs between them
  task automatic plan_fill(bit slot, bit buffer, int codes[$][2], int kind, output plan_t plan,
                           output int llrs);
    int position = 0;
    plan.delete();
    for (int i = 0; i < STORE_LLRS; i++) image[slot][i] = rng.range(-128, 127);
    foreach (codes[c]) begin
      job_rec rec;
      int     start = (c == 0 && rng.chance(50)) ? 0 : position + rng.range(0, 40);
      if (start + codes[c][1] > STORE_LLRS) break;
      rec = make_job(codes[c][0], codes[c][1], kind < 0 ? rng.range(0, 2) : kind);
      rec.llr_start = start;
      rec.buffer = int'(buffer);
      rec.core = rng.range(0, NUM_CORES - 1);
      for (int k = 0; k < rec.e; k++) image[slot][start+k] = stream_value(rec, k);
      plan.push_back(rec);
      position = start + rec.e;
    end
    llrs = position + rng.range(0, 13);
    if (llrs > STORE_LLRS) llrs = STORE_LLRS;
    planned += plan.size();
  endtask

  task automatic search(bit buffer, plan_t plan);
    while (!buf_valid[buffer] || filling[buffer]) @(posedge clk);
    valid_clear[buffer] <= 1'b1;
    owned[buffer]       <= 1'b1;
    @(posedge clk);
    valid_clear[buffer] <= 1'b0;
    foreach (plan[i]) issue(plan[i]);
    job_valid <= 1'b0;
    @(posedge clk);
    while (reading[buffer]) @(posedge clk);
    owned[buffer] <= 1'b0;
  endtask

  task automatic run_occasions(int count, int codes[$][$][2], int kind);
    fork
      for (int f = 0; f < count; f++) begin
        plan_t plan;
        int    llrs;
        plan_fill(1'(f % 2), 1'(f % 2), codes[f%codes.size()], kind, plan, llrs);
        void'(plans.try_put(plan));
        send_fill(1'(f % 2), 1'(f % 2), llrs);
        settle();
        if (int'(fill_len[f%2]) != llrs) begin
          fail($sformatf("fill %0d FILL_LEN %0d, sent %0d", f, fill_len[f%2], llrs));
        end
      end
      for (int f = 0; f < count; f++) begin
        plan_t plan;
        plans.get(plan);
        search(1'(f % 2), plan);
      end
    join
  endtask

  // Fills built here are well formed, so the stream reports nothing
  task automatic check_no_stream_events();
    if (pulse_dropped != 0 || pulse_abandoned != 0 || pulse_overflow != 0) begin
      fail($sformatf(
           "stream events: %0d dropped, %0d abandoned, %0d overflow",
           pulse_dropped,
           pulse_abandoned,
           pulse_overflow
           ));
    end
  endtask

  task automatic wait_drained(int limit);
    int start = cycle;
    while ((jobs_done < planned || !rr_idle) && cycle - start < limit) @(posedge clk);
    if (jobs_done != planned) fail($sformatf("%0d of %0d jobs loaded", jobs_done, planned));
    if (!rr_idle) fail("rate recovery not idle at the end");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_random();
    int codes[$][$][2];
    random_codes(6, 12, codes);
    gap_percent     = 20;
    job_gap_percent = 30;
    run_occasions(6, codes, -1);
    wait_drained(200000);
    check_no_stream_events();
  endtask

  // Both sides of every mode boundary, odd E, every start alignment, E = 4N
  task automatic test_corners();
    int list [$][2];
    int codes[$][$] [2];
    list = '{
        '{40, 300},
        '{12, 36},
        '{12, 48},
        '{12, 64},
        '{12, 72},
        '{16, 72},
        '{25, 112},
        '{26, 112},
        '{12, 108},
        '{40, 108},
        '{84, 108},
        '{60, 136},
        '{12, 200},
        '{12, 204},
        '{40, 300},
        '{140, 260},
        '{140, 164},
        '{100, 512},
        '{20, 101},
        '{12, 37},
        '{131, 289},
        '{140, 2048},
        '{12, 2048},
        '{40, 1024},
        '{100, 511},
        '{72, 513},
        '{140, 865}
    };
    for (int f = 0; f < 4; f++) codes.push_back(list);
    gap_percent     = 10;
    job_gap_percent = 0;
    run_occasions(4, codes, -1);
    wait_drained(200000);
    check_no_stream_events();
  endtask

  // Back-to-back identical codes. The steady interval between load_done
  // pulses and the first job's latency from acceptance to load_done must
  // both stay within E/8 + 16, and a waiting job is taken at its set-up
  // hand-off.
  task automatic test_cycles();
    int cases[$][2];
    int misses = 0;
    cases = '{
        '{12, 48},
        '{12, 72},
        '{12, 108},
        '{84, 108},
        '{60, 136},
        '{12, 864},
        '{140, 864},
        '{12, 2048},
        '{140, 2048},
        '{40, 300},
        '{140, 260},
        '{100, 512},
        '{12, 37},
        '{20, 101},
        '{131, 289},
        '{100, 511},
        '{72, 513},
        '{140, 865}
    };
    gap_percent = 0;
    job_gap_percent = 0;
    foreach (cases[c]) begin
      int     codes           [$][$] [2];
      int     list            [$][2];
      int     first = next_id;
      int     interval;
      int     latency;
      real    budget;
      bit     miss;
      string  verdict;
      job_rec rec;
      for (int i = 0; i < 5; i++) list.push_back(cases[c]);
      codes.push_back(list);
      run_occasions(1, codes, 0);
      wait_drained(20000);
      interval = 0;
      for (int i = first + 2; i < next_id; i++) begin
        if (jobs[i].done - jobs[i-1].done > interval) interval = jobs[i].done - jobs[i-1].done;
      end
      // Each job after the first waits in set-up and is taken two cycles
      // before its predecessor's load_start. accepted is one cycle early.
      for (int i = first + 1; i < next_id; i++) begin
        if (jobs[i].accepted + 1 != jobs[i-1].started - 2) begin
          fail($sformatf("job %0d taken at %0d, expected two cycles before load_start %0d of job %0d",
                         i, jobs[i].accepted + 1, jobs[i-1].started, i - 1));
        end
      end
      rec     = jobs[first];
      latency = rec.done - rec.accepted;
      budget  = real'(rec.e) / 8.0 + 16.0;
      miss    = (real'(interval) > budget) || (real'(latency) > budget);
      verdict = miss ? " MISS" : "";
      $display(
          "tb_ratrec: cycles A=%0d E=%0d N=%0d mode=%0d interval=%0d latency=%0d budget=%0.1f%s",
          rec.a, rec.e, rec.n, bng_dpi_job_mode(rec.handle), interval, latency, budget, verdict);
      if (miss) misses++;
    end
    if (misses != 0) fail($sformatf("%0d cases above E/8 + 16", misses));
  endtask

  // Stream rules: drops, abandonment, overflow, stalls, discard and TKEEP
  task automatic test_ingress();
    logic [63:0] data;
    int          previous;
    gap_percent = 0;
    data = 64'h7F80_1F20_E1E0_0102;

    // Beats outside a fill are dropped
    previous = pulse_dropped;
    send_one(data, '1, 1'b0, 1'b0, 0);
    send_one(data, '1, 1'b1, 1'b0, 1);
    repeat (2) @(posedge clk);
    settle();
    if (pulse_dropped != previous + 2) fail("beats outside a fill not counted as dropped");
    if (buf_valid != '0 || filling != '0) fail("dropped beats changed the buffers");

    // Short fill with TKEEP on its last beat
    send_one(data, '1, 1'b0, 1'b1, 0);
    settle();
    if (filling != 2'b01) fail("fill of buffer 0 not filling");
    send_one(data, '1, 1'b0, 1'b0, 1);
    send_one(data, 8'h0F, 1'b1, 1'b0, 1);
    settle();
    if (fill_len[0] != 15'd20 || !buf_valid[0] || !fill_done[0] || filling != '0) begin
      fail($sformatf("short fill: len %0d valid %b done %b", fill_len[0], buf_valid, fill_done));
    end

    // A first beat for a valid buffer waits for the discard
    fork
      send_one(data, '1, 1'b0, 1'b1, 0);
      begin
        repeat (5) @(posedge clk);
        settle();
        if (!filling[0] && buf_valid[0]) begin
          align();
          valid_clear[0] <= 1'b1;
          @(posedge clk);
          valid_clear[0] <= 1'b0;
        end else begin
          fail("first beat for a valid buffer was accepted");
        end
      end
    join
    settle();
    if (filling != 2'b01 || buf_valid[0] || fill_done[0]) fail("restart of buffer 0 failed");

    // Discard while filling is ignored
    valid_clear[0] <= 1'b1;
    @(posedge clk);
    valid_clear[0] <= 1'b0;
    settle();
    if (filling != 2'b01) fail("discard stopped a fill");

    // A new first beat abandons the unfinished fill
    previous = pulse_abandoned;
    send_one(data, '1, 1'b0, 1'b1, 1);
    repeat (2) @(posedge clk);
    settle();
    if (pulse_abandoned != previous + 1) fail("abandoned fill not pulsed");
    if (fill_len[0] != '0 || buf_valid[0] || filling != 2'b10) fail("abandoned fill state");

    // An owned buffer stalls its first beat
    send_one(data, '1, 1'b1, 1'b0, 1);
    @(posedge clk);
    valid_clear[1] <= 1'b1;
    owned[1]       <= 1'b1;
    @(posedge clk);
    valid_clear[1] <= 1'b0;
    fork
      send_one(data, '1, 1'b1, 1'b1, 1);
      begin
        repeat (4) @(posedge clk);
        settle();
        if (fill_done[1] != 1'b1 || fill_len[1] != 15'd16) fail("first beat for an owned buffer");
        align();
        owned[1] <= 1'b0;
      end
    join
    settle();
    if (fill_len[1] != 15'd8 || !buf_valid[1]) fail("fill after release");

    // Overflow past 16,384 LLRs
    valid_clear <= 2'b11;
    @(posedge clk);
    valid_clear <= 2'b00;
    previous = pulse_overflow;
    for (int b = 0; b < STORE_WORDS + 3; b++) begin
      send_beat(data, '1, b == STORE_WORDS + 2, b == 0, 0);
    end
    stream_idle();
    repeat (2) @(posedge clk);
    settle();
    if (pulse_overflow != previous + 3)
      fail($sformatf("overflow pulses %0d", pulse_overflow - previous));
    if (fill_len[0] != 15'(STORE_LLRS) || !buf_valid[0]) fail("overflow fill state");
    valid_clear <= 2'b11;
    @(posedge clk);
    valid_clear <= 2'b00;
    repeat (2) @(posedge clk);
    settle();
    if (pulse_dropped != 2 || pulse_abandoned != 1 || pulse_overflow != 3) begin
      fail($sformatf(
           "stream events: %0d dropped, %0d abandoned, %0d overflow",
           pulse_dropped,
           pulse_abandoned,
           pulse_overflow
           ));
    end
  endtask

  // Reset in the middle of fills and loads, with the source still sending
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      int codes[$][$][2];
      int previous;
      random_codes(3, 10, codes);
      gap_percent     = 10;
      job_gap_percent = 10;
      fork
        run_occasions(3, codes, -1);
      join_none
      repeat (rng.range(100, 6000)) @(posedge clk);
      disable fork;

      // A beat without the marker stays on the stream through reset
      align();
      s_tvalid    <= 1'b1;
      s_tuser     <= 2'b00;
      s_tlast     <= 1'b0;
      job_valid   <= 1'b0;
      owned       <= '0;
      valid_clear <= '0;
      previous = pulse_dropped;
      u_clock.reset(rng.range(1, 5));
      for (int c = 0; c < NUM_CORES; c++) loading[c] = null;
      plans = new();
      planned = 0;
      jobs_done = 0;

      // First cycle out of reset
      settle();
      if (buf_valid != '0 || filling != '0 || fill_len != '0 || fill_done != '0) begin
        fail("fill state survived reset");
      end
      if (reading != '0 || load_start != '0 || chan_we != '0 || load_done != '0) begin
        fail("rate recovery active after reset");
      end
      repeat (3) @(posedge clk);
      stream_idle();
      settle();
      if (pulse_dropped == previous) fail("beat without marker after reset was not dropped");
      if (!rr_idle) fail("rate recovery not idle after reset");

      // A clean occasion afterwards
      codes.delete();
      codes.push_back('{'{40, 864}, '{140, 260}, '{12, 108}, '{100, 2048}});
      gap_percent     = 0;
      job_gap_percent = 0;
      run_occasions(1, codes, -1);
      wait_drained(20000);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    int    seed;
    test        = plusarg_string("test", "random");
    seed        = plusarg_int("seed", 1);
    rng         = new(longint'(seed));
    cycle       = 0;

    s_tvalid    = 1'b0;
    s_tdata     = '0;
    s_tkeep     = '0;
    s_tlast     = 1'b0;
    s_tuser     = '0;
    owned       = '0;
    valid_clear = '0;
    job_valid   = 1'b0;
    job         = '0;

    u_clock.reset(4);
    if (s_tready) fail("TREADY in the first cycle after reset");

    case (test)
      "random":  test_random();
      "corners": test_corners();
      "cycles":  test_cycles();
      "ingress": test_ingress();
      "reset":   test_reset();
      default:   $fatal(1, "tb_ratrec: unknown test %s", test);
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("tb_ratrec: PASS %s seed %0d, %0d loads checked", test, seed, checked);
    end else begin
      $display("tb_ratrec: FAIL %s seed %0d, %0d errors", test, seed, errors);
    end
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display(
        "tb_ratrec: FAIL time-out, cycle %0d valid %b filling %b owned %b tvalid %b tready %b user %b jobs %0d of %0d",
        cycle, buf_valid, filling, owned, s_tvalid, s_tready, s_tuser, jobs_done, planned);
    $finish;
  end

  always @(posedge clk) begin
    if (trace_beats && job_valid && job_ready) begin
      $display("job %0d accepted id %0d a %0d e %0d start %0d", cycle, job.occasion, job.a, job.e,
               job.llr_start);
    end
    if (trace_beats && load_start != '0) begin
      $display("load %0d id %0d", cycle, load_job.job.occasion);
    end
    if (trace_beats && s_tvalid && s_tready) begin
      $display("beat %0d user %b last %b keep %h len0 %0d len1 %0d", cycle, s_tuser, s_tlast,
               s_tkeep, fill_len[0], fill_len[1]);
    end
  end

  // Nothing is taken or driven in reset, checked from the first edge in it
  int reset_edges;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  always @(negedge clk) begin
    if (!rst_n && reset_edges > 0) begin
      if (s_tready) fail("TREADY in reset");
      if (job_ready) fail("job_ready in reset");
      if (store_rd || load_start != '0 || chan_we != '0 || load_done != '0) begin
        fail("rate recovery strobe in reset");
      end
    end
  end

endmodule

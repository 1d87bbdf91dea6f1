// ============================================================================
// tb_sched_scan.sv : scan-build scheduler against a reference enumeration
// ============================================================================

// Reference functions take the whole configuration and read only the fields
// they need, and outcomes filled by a task are not always read. The monitor
// pushes to queues with blocking assignments.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module tb_sched_scan;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;

  localparam int unsigned SkippedW = SKIPPED_W;
  localparam int unsigned MaxWait = 200000;

  // ==========================================================================
  // Clock, reset and scheduler
  // ==========================================================================

  logic clk;
  logic rst_ni;

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_ni)
  );

  logic                                              go;
  logic                                              go_buffer;
  logic                                              go_reuse;
  occ_config_t                                       live_cfg;
  logic                                              abort;
  logic         [ NUM_BUFS-1:0]                      discard;
  logic                                              go_full;
  logic         [    OCC_W-1:0]                      occasion;
  logic                                              busy;
  logic                                              pending;
  logic         [ NUM_BUFS-1:0]                      owned;
  logic         [ SkippedW-1:0]                      skipped_inc;
  logic         [ NUM_BUFS-1:0]                      valid_clear;
  logic         [ NUM_BUFS-1:0]                      buffer_valid;
  logic         [ NUM_BUFS-1:0]                      filling;
  logic         [ NUM_BUFS-1:0]                      fill_start;
  logic         [ NUM_BUFS-1:0][STORE_LLR_IDX_W-1:0] fill_len;
  logic                                              job_valid;
  job_t                                              job;
  logic                                              job_ready;
  logic         [ NUM_BUFS-1:0]                      rr_reading;
  logic                                              rr_idle;
  logic         [NUM_CORES-1:0]                      chan_release;
  logic         [NUM_CORES-1:0]                      result_valid;
  logic         [NUM_CORES-1:0]                      result_ready;
  core_result_t [NUM_CORES-1:0]                      result;
  logic                                              end_valid;
  end_info_t                                         end_info;
  logic                                              end_ready;

  bng_sched #(
      .Build   (BUILD_SCAN),
      .SkippedW(SkippedW)
  ) u_sched (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .go_i          (go),
      .go_buffer_i   (go_buffer),
      .go_reuse_i    (go_reuse),
      .live_cfg_i    (live_cfg),
      .abort_i       (abort),
      .discard_i     (discard),
      .go_full_o     (go_full),
      .occasion_o    (occasion),
      .busy_o        (busy),
      .pending_o     (pending),
      .owned_o       (owned),
      .skipped_inc_o (skipped_inc),
      .valid_clear_o (valid_clear),
      .valid_i       (buffer_valid),
      .filling_i     (filling),
      .fill_start_i  (fill_start),
      .fill_len_i    (fill_len),
      .job_valid_o   (job_valid),
      .job_o         (job),
      .job_ready_i   (job_ready),
      .rr_reading_i  (rr_reading),
      .rr_idle_i     (rr_idle),
      .chan_release_i(chan_release),
      .result_valid_i(result_valid),
      .result_ready_i(result_ready),
      .result_i      (result),
      .end_valid_o   (end_valid),
      .end_o         (end_info),
      .end_ready_i   (end_ready)
  );

  bng_rng                 rng;
  int                     errors;
  int                     stall_percent;

  // Back-pressure is drawn once a cycle, on the falling edge
  logic                   rr_stall;
  logic   [NUM_CORES-1:0] core_stall;
  logic                   end_stall;

  always @(negedge clk) begin
    rr_stall  = rng.chance(stall_percent);
    end_stall = rng.chance(stall_percent);
    for (int c = 0; c < NUM_CORES; c++) core_stall[c] = rng.chance(stall_percent);
  end

  function automatic void fail(string text);
    errors++;
    $display("tb_sched_scan: FAIL %s", text);
  endfunction

  // ==========================================================================
  // Ingress: valid flags and fill lengths set by the test
  // ==========================================================================

  logic [NUM_BUFS-1:0] fill_set;

  assign filling    = '0;
  assign fill_start = '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid <= '0;
    end else begin
      buffer_valid <= (buffer_valid & ~valid_clear) | fill_set;
    end
  end

  // ==========================================================================
  // Rate recovery: one job at a time, reads its buffer for a few cycles
  // ==========================================================================

  job_t rr_job_q;
  int   rr_left_q;
  logic rr_busy_q;
  logic rr_hand_q;

  assign job_ready = !rr_busy_q && !rr_stall;
  assign rr_idle   = !rr_busy_q;

  always_comb begin
    rr_reading = '0;
    if (rr_busy_q) rr_reading[rr_job_q.buffer] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_busy_q <= 1'b0;
      rr_hand_q <= 1'b0;
      rr_left_q <= 0;
    end else begin
      rr_hand_q <= 1'b0;
      if (job_valid && job_ready) begin
        rr_busy_q <= 1'b1;
        rr_job_q  <= job;
        rr_left_q <= rng.range(1, 6);
      end else if (rr_busy_q) begin
        if (rr_left_q == 0) begin
          rr_busy_q <= 1'b0;
          rr_hand_q <= 1'b1;
        end else begin
          rr_left_q <= rr_left_q - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Cores: decode each job for a while, release its buffer, report
  // ==========================================================================

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    job_t queue[$];
    job_t current_q;
    int left_q;
    logic decoding_q;

    assign result_ready[c] = result_valid[c] && !core_stall[c];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        queue.delete();
        decoding_q      <= 1'b0;
        result_valid[c] <= 1'b0;
        chan_release[c] <= 1'b0;
        left_q          <= 0;
      end else begin
        chan_release[c] <= 1'b0;
        if (rr_hand_q && int'(rr_job_q.core) == c) queue.push_back(rr_job_q);

        if (result_valid[c] && result_ready[c]) result_valid[c] <= 1'b0;

        if (decoding_q) begin
          if (left_q == 0) begin
            if (!result_valid[c] || result_ready[c]) begin
              decoding_q      <= 1'b0;
              chan_release[c] <= 1'b1;
              result_valid[c] <= 1'b1;
              result[c]       <= '0;
              result[c].job   <= current_q;
              result[c].early <= rng.chance(30);
            end
          end else begin
            left_q <= left_q - 1;
          end
        end else if (queue.size() > 0) begin
          current_q  <= queue.pop_front();
          decoding_q <= 1'b1;
          left_q     <= rng.range(2, 40);
        end
      end
    end
  end

  // ==========================================================================
  // Records and counter increments
  // ==========================================================================

  assign end_ready = end_valid && !end_stall;

  end_info_t records          [$];
  job_t      issued           [$];
  int        early_reports    [int];
  longint    skipped_sum;
  longint    skipped_expected;

  // Queues are written with blocking assignments, read by the test
  always @(posedge clk) begin
    if (!rst_ni) begin
      skipped_sum      = 0;
      skipped_expected = 0;
    end else begin
      if (end_valid && end_ready) begin
        records.push_back(end_info);
        skipped_expected += longint'(end_info.skipped[SkippedW-1:0]);
      end
      if (job_valid && job_ready) issued.push_back(job);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (result_valid[c] && result_ready[c] && result[c].early) begin
          automatic int occ = int'(result[c].job.occasion);
          early_reports[occ] = early_reports.exists(occ) ? early_reports[occ] + 1 : 1;
        end
      end
      skipped_sum += longint'(skipped_inc);
    end
  end

  // Offers counted from the last clear, so that a test can act in the cycle
  // of an occasion's 96th offer. The test clears it after writing the GO.
  int offers;

  always @(posedge clk) begin
    if (rst_ni && u_sched.enum_offer) offers++;
  end

  // ==========================================================================
  // Reference enumeration
  // ==========================================================================

  typedef struct {
    int al_log2;
    int cce;
    int size_idx;
  } position_t;

  typedef struct {
    position_t jobs[$];
    int        invalid;
    bit        short_fill;
    bit        limit;
    int        skipped;
    int        next_index;   // -1 when every position was searched
    int        start_index;
  } outcome_t;

  function automatic int order_rank(int al_log2, int cce, int size_idx);
    return (NUM_AL - 1 - al_log2) * 4096 + cce * 8 + size_idx;
  endfunction

  function automatic void positions(occ_config_t cfg, ref position_t list[$]);
    list.delete();
    for (int al_log2 = NUM_AL - 1; al_log2 >= 0; al_log2--) begin
      int al = 1 << al_log2;
      if (!cfg.scan_al_mask[al_log2]) continue;
      for (int cce = 0; cce + al <= int'(cfg.n_cce); cce += al) begin
        for (int s = 0; s < NUM_SIZES; s++) begin
          if (cfg.scan_size_mask[s]) list.push_back('{al_log2, cce, s});
        end
      end
    end
  endfunction

  function automatic int first_index(occ_config_t cfg, const ref position_t list[$]);
    int start = order_rank(
        int'(cfg.scan_start.al_log2), int'(cfg.scan_start.cce), int'(cfg.scan_start.size_idx)
    );
    foreach (list[i]) begin
      if (order_rank(list[i].al_log2, list[i].cce, list[i].size_idx) >= start) return i;
    end
    return list.size();
  endfunction

  function automatic bit e_short(occ_config_t cfg, position_t p);
    return (int'(cfg.cce_llrs) << p.al_log2) < int'(cfg.sizes[p.size_idx]) + 24;
  endfunction

  function automatic bit past_fill(occ_config_t cfg, position_t p, int fill);
    return (p.cce + (1 << p.al_log2)) * int'(cfg.cce_llrs) > fill;
  endfunction

  function automatic void expect_search(occ_config_t cfg, int fill, ref outcome_t out);
    position_t list[$];
    int i;
    positions(cfg, list);
    out.jobs.delete();
    out.invalid = 0;
    out.short_fill = 0;
    out.start_index = first_index(cfg, list);
    i = out.start_index;
    while (i < list.size() && out.jobs.size() < SCAN_JOBS) begin
      if (e_short(cfg, list[i])) begin
        out.invalid++;
      end else if (past_fill(cfg, list[i], fill)) begin
        out.invalid++;
        out.short_fill = 1;
      end else begin
        out.jobs.push_back(list[i]);
      end
      i++;
    end
    out.limit = i < list.size();
    out.skipped = list.size() - i;
    out.next_index = out.limit ? i : -1;
  endfunction

  function automatic scan_pos_t to_pos(position_t p);
    return
    '{al_log2: AL_LOG2_W'(p.al_log2), cce: CCE_W'(p.cce), size_idx: SIZE_IDX_W'(p.size_idx)}
    ;
  endfunction

  function automatic string position_text(position_t p);
    return $sformatf("AL log2 %0d CCE %0d size %0d", p.al_log2, p.cce, p.size_idx);
  endfunction

  function automatic string job_text(job_t j);
    return $sformatf(
        "occ %0d cand %0d AL log2 %0d CCE %0d size %0d A %0d E %0d llr %0d core %0d",
        j.occasion,
        j.cand,
        j.al_log2,
        j.first_cce,
        j.size_idx,
        j.a,
        j.e,
        j.llr_start,
        j.core
    );
  endfunction

  function automatic scan_pos_t job_pos(job_t j);
    return '{al_log2: j.al_log2, cce: j.first_cce, size_idx: j.size_idx};
  endfunction

  function automatic scan_pos_t index_pos(occ_config_t cfg, int index);
    position_t list[$];
    positions(cfg, list);
    if (index < 0 || index >= list.size())
      return '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};
    return to_pos(list[index]);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // The stream stalls a first beat for an owned buffer, so a test that fills
  // one has lost track of ownership
  task automatic fill(int buffer, int length);
    @(negedge clk);
    if (owned[buffer]) fail($sformatf("fill into owned buffer %0d", buffer));
    fill_len[buffer] = STORE_LLR_IDX_W'(length);
    fill_set[buffer] = 1'b1;
    @(negedge clk);
    fill_set = '0;
  endtask

  task automatic write_go(int buffer, bit reuse);
    @(negedge clk);
    while (go_full) @(negedge clk);
    go = 1'b1;
    go_buffer = 1'(buffer);
    go_reuse = reuse;
    @(negedge clk);
    go = 1'b0;
  endtask

  task automatic write_abort();
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
  endtask

  task automatic write_discard(int buffer);
    @(negedge clk);
    discard[buffer] = 1'b1;
    @(negedge clk);
    discard = '0;
  endtask

  function automatic int find_record(int occ);
    foreach (records[i]) begin
      if (int'(records[i].occasion) == occ) return i;
    end
    return -1;
  endfunction

  // Index of the end record of an occasion, -1 after a time-out
  task automatic wait_record(int occ, output int index);
    int waited = 0;
    index = find_record(occ);
    while (index < 0 && waited < MaxWait) begin
      @(posedge clk);
      waited++;
      index = find_record(occ);
    end
    if (index < 0) fail($sformatf("timeout waiting for the end record of occasion %0d", occ));
  endtask

  function automatic occ_config_t random_config();
    occ_config_t cfg = '0;
    cfg.cce_llrs = CCE_LLRS_W'(4 * rng.range(4, 32));
    cfg.n_cce = CCE_W'(rng.chance(20) ? CCE_MAX : rng.range(0, CCE_MAX));
    for (int s = 0; s < NUM_SIZES; s++) cfg.sizes[s] = A_W'(rng.range(A_MIN, A_MAX));
    cfg.scan_al_mask   = rng.chance(40) ? '1 : NUM_AL'(rng.next32());
    cfg.scan_size_mask = rng.chance(10) ? '0 : NUM_SIZES'(rng.next32());
    cfg.scan_threshold = (MARGIN_W - 1)'(rng.next32());
    if (rng.chance(30)) begin
      cfg.scan_start = '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};
    end else begin
      cfg.scan_start = '{
          al_log2: AL_LOG2_W'(rng.range(0, NUM_AL - 1)),
          cce: CCE_W'(rng.range(0, 255)),
          size_idx: SIZE_IDX_W'(rng.range(0, 3))
      };
    end
    return cfg;
  endfunction

  function automatic int random_fill(occ_config_t cfg);
    int full = int'(cfg.n_cce) * int'(cfg.cce_llrs);
    if (rng.chance(70)) return full > STORE_LLRS ? STORE_LLRS : full;
    return rng.range(0, full > STORE_LLRS ? STORE_LLRS : full);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_jobs(string name, int occ, occ_config_t cfg, int buffer,
                            position_t expected[$], job_t seen[$]);
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d jobs issued, expected %0d", name, seen.size(), expected.size()));
    end
    foreach (seen[i]) begin
      job_t j = seen[i];
      position_t p;
      if (i >= expected.size()) break;
      p = expected[i];
      if (int'(j.occasion) != occ || int'(j.cand) != i || int'(j.al_log2) != p.al_log2 ||
          int'(j.first_cce) != p.cce || int'(j.size_idx) != p.size_idx ||
          j.a != cfg.sizes[p.size_idx] || int'(j.e) != (int'(cfg.cce_llrs) << p.al_log2) ||
          int'(j.llr_start) != p.cce * int'(cfg.cce_llrs) || int'(j.buffer) != buffer ||
          int'(j.core) >= NUM_CORES || j.threshold != cfg.scan_threshold || j.rntis != '0 ||
          j.merged != '0) begin
        fail($sformatf(
             "%s: job %0d is %s, expected occ %0d %s", name, i, job_text(j), occ, position_text(p)
             ));
        break;
      end
    end
  endtask

  function automatic string end_text(end_info_t r);
    return $sformatf(
        "occ %0d status %02h decodes %0d early %0d skipped %0d invalid %0d next %04h",
        r.occasion,
        r.status,
        r.decodes,
        r.early,
        r.skipped,
        r.invalid,
        r.scan_next
    );
  endfunction

  function automatic void check_end(string name, end_info_t r, int occ, logic [15:0] status,
                                    int decodes, int skipped, int invalid, scan_pos_t next);
    int        early = early_reports.exists(occ) ? early_reports[occ] : 0;
    end_info_t expected = '0;
    expected.occasion = OCC_W'(occ);
    expected.status = status;
    expected.decodes = 8'(decodes);
    expected.early = 8'(early);
    expected.skipped = NUM_CAND'(skipped);
    expected.invalid = NUM_CAND'(invalid);
    expected.scan_next = next;
    if (r != expected) begin
      fail($sformatf("%s: end record %s, expected %s", name, end_text(r), end_text(expected)));
    end
  endfunction

  function automatic logic [15:0] flags(bit cancelled, bit abandoned, bit aborted, bit short_fill,
                                        bit limit, bit reused);
    logic [15:0] value = '0;
    value[END_CANCELLED]  = cancelled;
    value[END_ABANDONED]  = abandoned;
    value[END_ABORTED]    = aborted;
    value[END_SHORT_FILL] = short_fill;
    value[END_SCAN_LIMIT] = limit;
    value[END_REUSED]     = reused;
    return value;
  endfunction

  // A buffer left held by SCAN_LIMIT is discarded before a new fill
  task automatic release_held(int buffer);
    @(negedge clk);
    if (owned[buffer]) write_discard(buffer);
  endtask

  // Runs one occasion to its end and checks it against the reference
  task automatic run_occasion(string name, occ_config_t cfg, int buffer, bit reuse, int fill_length,
                              ref outcome_t out);
    int occ;
    int index;
    live_cfg = cfg;
    issued.delete();
    if (!reuse) begin
      release_held(buffer);
      fill(buffer, fill_length);
    end
    write_go(buffer, reuse);
    occ = int'(occasion);
    wait_record(occ, index);
    cycles(2);
    expect_search(cfg, fill_length, out);
    check_jobs(name, occ, cfg, buffer, out.jobs, issued);
    if (index >= 0) begin
      check_end(name, records[index], occ, flags(0, 0, 0, out.short_fill, out.limit, reuse),
                out.jobs.size(), out.skipped, out.invalid, index_pos(cfg, out.next_index));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Random configurations, each searched once from its SCAN_START
  task automatic test_random(int count);
    outcome_t out;
    for (int n = 0; n < count; n++) begin
      occ_config_t cfg = random_config();
      run_occasion($sformatf("random %0d", n), cfg, n % 2, 1'b0, random_fill(cfg), out);
    end
  endtask

  // A 135-CCE CORESET searched with reuse GOs, each from the position the
  // last one reported, until every position was searched exactly once
  task automatic test_continue();
    occ_config_t cfg = '0;
    outcome_t    out;
    position_t   list              [$];
    int          searched          [int];
    int          rounds = 0;
    int          invalid_total = 0;
    cfg.cce_llrs = CCE_LLRS_W'(CCE_LLRS_RESET);
    cfg.n_cce = CCE_W'(CCE_MAX);
    cfg.sizes = {A_W'(140), A_W'(100), A_W'(57), A_W'(12)};
    cfg.scan_al_mask = '1;
    cfg.scan_size_mask = '1;
    cfg.scan_start = '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};
    positions(cfg, list);

    release_held(0);
    fill(0, CCE_MAX * CCE_LLRS_RESET);
    do begin
      int index;
      run_occasion($sformatf("continue %0d", rounds), cfg, 0, rounds > 0, CCE_MAX * CCE_LLRS_RESET,
                   out);
      index = find_record(int'(occasion));
      foreach (out.jobs[i]) begin
        int rank = order_rank(out.jobs[i].al_log2, out.jobs[i].cce, out.jobs[i].size_idx);
        if (searched.exists(rank))
          fail($sformatf("continue: position rank %0d searched twice", rank));
        searched[rank] = 1;
      end
      invalid_total += out.invalid;
      if (index >= 0) cfg.scan_start = records[index].scan_next;
      rounds++;
    end while (out.limit && rounds < 20);

    if (out.limit) fail("continue: still limited after 20 occasions");
    if (searched.size() + invalid_total != list.size()) begin
      fail($sformatf(
           "continue: %0d searched and %0d invalid of %0d positions",
           searched.size(),
           invalid_total,
           list.size()
           ));
    end
    $display("tb_sched_scan: continue covered %0d positions (%0d decodes) in %0d occasions",
             list.size(), searched.size(), rounds);
  endtask

  // A GO while another is pending cancels it with every position skipped
  task automatic test_cancel(int count);
    for (int n = 0; n < count; n++) begin
      occ_config_t cfg = random_config();
      position_t   list                  [$];
      outcome_t    out;
      int          index;
      int          start;
      int          occ;
      live_cfg = cfg;
      write_go(1, 1'b0);
      occ = int'(occasion);
      positions(cfg, list);
      start = first_index(cfg, list);
      cycles(rng.range(1, 4));
      run_occasion($sformatf("after cancel %0d", n), random_config(), 0, 1'b0, STORE_LLRS, out);
      index = find_record(occ);
      if (index < 0) fail($sformatf("cancel %0d: no end record", n));
      else begin
        check_end($sformatf("cancel %0d", n), records[index], occ, flags(1, 0, 0, 0, 0, 0), 0,
                  list.size() - start, 0, index_pos(cfg, start < list.size() ? start : -1));
      end
    end
  endtask

  // A GO cancelled before its start skips every position from SCAN_START
  task automatic check_cancelled(string name, end_info_t r, int occ, occ_config_t cfg);
    position_t list  [$];
    int        start;
    positions(cfg, list);
    start = first_index(cfg, list);
    check_end(name, r, occ, flags(1, 0, 0, 0, 0, 0), 0, list.size() - start, 0, index_pos(
              cfg, start < list.size() ? start : -1));
  endtask

  // The positions before the reported next one are exactly the issued jobs
  // and the invalid positions, in order
  task automatic check_stopped(string name, end_info_t r, int occ, occ_config_t cfg,
                               int fill_length, bit by_abort);
    position_t        list                             [$];
    int               next_index;
    int               invalid_before = 0;
    bit               short_before = 0;
    int               job_index = 0;
    bit               limit = r.status[END_SCAN_LIMIT];
    bit               remaining;
    logic      [15:0] status;
    scan_pos_t        next;

    positions(cfg, list);
    next_index = list.size();
    foreach (list[i]) begin
      if (to_pos(list[i]) == r.scan_next && r.skipped != '0) begin
        next_index = i;
        break;
      end
    end

    for (int i = first_index(cfg, list); i < next_index; i++) begin
      if (e_short(cfg, list[i]) || past_fill(cfg, list[i], fill_length)) begin
        invalid_before++;
        short_before |= !e_short(cfg, list[i]);
      end else if (job_index < issued.size() && to_pos(list[i]) == job_pos(issued[job_index])) begin
        job_index++;
      end else begin
        fail($sformatf("%s: position %0d before next was not issued in order", name, i));
        break;
      end
    end
    if (job_index != issued.size()) begin
      fail($sformatf(
           "%s: %0d jobs issued, %0d before the reported next position",
           name,
           issued.size(),
           job_index
           ));
    end

    remaining = next_index < list.size() && !limit;
    status = flags(0, !by_abort && remaining, by_abort && remaining, short_before, limit, 0);
    next = next_index < list.size() ? to_pos(list[next_index]) : index_pos(cfg, -1);
    check_end(name, r, occ, status, issued.size(), list.size() - next_index, invalid_before, next);
    if (limit && issued.size() != SCAN_JOBS) begin
      fail($sformatf("%s: SCAN_LIMIT with %0d decodes", name, issued.size()));
    end
  endtask

  // An occasion stopped after some jobs reports the first position not
  // issued, the positions after it as skipped and the invalid ones before it
  task automatic test_stop(int count);
    for (int n = 0; n < count; n++) begin
      occ_config_t cfg = random_config();
      int          base;
      int          occ;
      int          fill_length = random_fill(cfg);
      int          stop_after = rng.range(0, 20);
      bit          by_abort = rng.chance(50);
      int          waited = 0;
      cfg.n_cce = CCE_W'(CCE_MAX);
      cfg.scan_size_mask[0] = 1'b1;
      live_cfg = cfg;
      issued.delete();
      release_held(0);
      fill(0, fill_length);
      write_go(0, 1'b0);
      occ = int'(occasion);
      while (issued.size() < stop_after && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (by_abort) write_abort();
      else write_go(0, 1'b1);
      wait_record(occ, base);
      cycles(2);
      if (base < 0) continue;

      if (records[base].status[END_CANCELLED]) begin
        check_cancelled($sformatf("stop %0d, cancelled", n), records[base], occ, cfg);
        if (issued.size() != 0) fail($sformatf("stop %0d: cancelled GO issued jobs", n));
      end else begin
        check_stopped($sformatf("stop %0d", n), records[base], occ, cfg, fill_length, by_abort);
      end

      // The occasion that replaced it runs to its end
      if (!by_abort) begin
        occ_config_t again = cfg;
        outcome_t    rest;
        int          index;
        wait_record(occ + 1, index);
        cycles(2);
        expect_search(again, fill_length, rest);
        if (index >= 0) begin
          check_end($sformatf("after stop %0d", n), records[index], occ + 1, flags(
                    0, 0, 0, rest.short_fill, rest.limit, 1), rest.jobs.size(), rest.skipped,
                    rest.invalid, index_pos(again, rest.next_index));
        end
      end
    end
  endtask

  // A 135-CCE CORESET with four sizes whose first 96 positions are all valid
  function automatic occ_config_t limit_config();
    occ_config_t cfg = '0;
    cfg.cce_llrs = CCE_LLRS_W'(CCE_LLRS_RESET);
    cfg.n_cce = CCE_W'(CCE_MAX);
    cfg.sizes = {A_W'(140), A_W'(100), A_W'(57), A_W'(12)};
    cfg.scan_al_mask = '1;
    cfg.scan_size_mask = '1;
    cfg.scan_start = '{al_log2: AL_LOG2_W'(NUM_AL - 1), cce: '0, size_idx: '0};
    return cfg;
  endfunction

  // Waits until no job is offered or in rate recovery, then compares the
  // ownership of both buffers
  task automatic check_owned(string name, logic [NUM_BUFS-1:0] expected);
    int waited = 0;
    while ((job_valid || !rr_idle) && waited < MaxWait) begin
      @(posedge clk);
      waited++;
    end
    cycles(2);
    if (owned != expected) begin
      fail($sformatf("%s: buffers owned %b, expected %b", name, owned, expected));
    end
  endtask

  // End record of an occasion that ran, or ended with SCAN_LIMIT, against
  // the reference search
  task automatic check_search(string name, int occ, occ_config_t cfg, int fill_length, bit reused,
                              output outcome_t out);
    int index;
    wait_record(occ, index);
    cycles(2);
    expect_search(cfg, fill_length, out);
    if (index >= 0) begin
      check_end(name, records[index], occ, flags(0, 0, 0, out.short_fill, out.limit, reused),
                out.jobs.size(), out.skipped, out.invalid, index_pos(cfg, out.next_index));
    end
  endtask

  // A buffer searched up to SCAN_LIMIT stays owned until a reuse GO
  // continues it, a DISCARD releases it or a GO without reuse names it
  task automatic test_hold();
    occ_config_t cfg = limit_config();
    occ_config_t rest = limit_config();
    outcome_t    out;
    int          full = CCE_MAX * CCE_LLRS_RESET;
    int          occ;
    int          index;
    int          waited;

    write_discard(0);
    write_discard(1);
    check_owned("hold, start", '0);

    // Held, then released by DISCARD
    run_occasion("hold, first", cfg, 0, 1'b0, full, out);
    if (!out.limit) fail("hold: the first occasion did not reach SCAN_LIMIT");
    check_owned("hold after SCAN_LIMIT", 2'b01);
    write_abort();
    check_owned("hold after ABORT", 2'b01);
    write_discard(0);
    check_owned("hold after DISCARD", '0);

    // Held, then continued by a reuse GO, which searches the same fill
    run_occasion("hold, again", cfg, 0, 1'b0, full, out);
    check_owned("hold before reuse", 2'b01);
    index = find_record(int'(occasion));
    if (index >= 0) rest.scan_start = records[index].scan_next;
    run_occasion("hold, continued", rest, 0, 1'b1, full, out);
    check_owned("hold after the continuation", {1'b0, out.limit});

    // Held, then released by a GO without reuse, which waits for a new fill
    run_occasion("hold, third", cfg, 0, 1'b0, full, out);
    live_cfg = cfg;
    issued.delete();
    write_go(0, 1'b0);
    occ = int'(occasion);
    check_owned("hold after a GO without reuse", '0);
    if (!pending) fail("hold: a GO without reuse did not wait for its fill");
    fill(0, full);
    check_search("hold, refilled", occ, cfg, full, 1'b0, out);
    check_jobs("hold, refilled", occ, cfg, 0, out.jobs, issued);
    write_discard(0);

    // A GO without reuse accepted while the occasion on its buffer runs to
    // SCAN_LIMIT leaves the buffer free for the fill it waits for
    live_cfg = cfg;
    issued.delete();
    fill(0, full);
    write_go(0, 1'b0);
    occ = int'(occasion);
    waited = 0;
    while (issued.size() < 8 && waited < MaxWait) begin
      @(posedge clk);
      waited++;
    end
    write_go(0, 1'b0);
    check_search("hold, GO during the search", occ, cfg, full, 1'b0, out);
    check_jobs("hold, GO during the search", occ, cfg, 0, out.jobs, issued);
    check_owned("hold, GO during the search", '0);
    issued.delete();
    fill(0, full);
    check_search("hold, after the GO during the search", occ + 1, cfg, full, 1'b0, out);
    write_discard(0);

    // ABORT in the cycle after the 96th offer ends the occasion with
    // SCAN_LIMIT alone, and the buffer is held
    live_cfg = cfg;
    issued.delete();
    fill(0, full);
    write_go(0, 1'b0);
    occ = int'(occasion);
    waited = 0;
    @(negedge clk);
    while (!(job_valid && int'(job.occasion) == occ && int'(job.cand) == SCAN_JOBS - 1) &&
           waited < MaxWait) begin
      @(negedge clk);
      waited++;
    end
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    check_search("hold, ABORT after the 96th decode", occ, cfg, full, 1'b0, out);
    check_owned("hold, ABORT after the 96th decode", 2'b01);
    write_discard(0);

    // A pending GO that starts in the cycle after the 96th offer does the same
    live_cfg = cfg;
    issued.delete();
    fill(0, full);
    write_go(0, 1'b0);
    offers = 0;
    occ = int'(occasion);
    while (pending) @(negedge clk);
    live_cfg = rest;
    fill_len[1] = STORE_LLR_IDX_W'(full);
    write_go(1, 1'b0);
    waited = 0;
    @(negedge clk);
    while (!(u_sched.enum_offer && offers == SCAN_JOBS - 1) && waited < MaxWait) begin
      @(negedge clk);
      waited++;
    end
    if (owned[1] || buffer_valid[1]) fail("hold: buffer 1 is not free before its fill");
    fill_set[1] = 1'b1;
    @(negedge clk);
    fill_set = '0;
    check_search("hold, start after the 96th decode", occ, cfg, full, 1'b0, out);
    check_search("hold, started after the 96th decode", occ + 1, rest, full, 1'b0, out);
    check_owned("hold, start after the 96th decode", {out.limit, 1'b1});
    write_discard(0);
    write_discard(1);
    check_owned("hold, end", '0);

    // A DISCARD in the cycle of the 96th offer is ignored, because the
    // buffer is owned, and the hold begins. One in the cycle of the
    // SCAN_LIMIT end keeps the hold from beginning.
    for (int late = 0; late < 2; late++) begin
      live_cfg = cfg;
      issued.delete();
      fill(0, full);
      write_go(0, 1'b0);
      occ = int'(occasion);
      offers = 0;
      waited = 0;
      @(negedge clk);
      while (!(u_sched.enum_offer && offers == SCAN_JOBS - 1) && waited < MaxWait) begin
        @(negedge clk);
        waited++;
      end
      while (late == 1 && !u_sched.limit_end && waited < MaxWait) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= MaxWait) fail("hold: the occasion never reached SCAN_LIMIT");
      discard[0] = 1'b1;
      @(negedge clk);
      discard = '0;
      check_search("hold, DISCARD at the end", occ, cfg, full, 1'b0, out);
      if (late == 0) begin
        check_owned("hold, DISCARD in the 96th offer cycle", 2'b01);
        write_discard(0);
      end else begin
        check_owned("hold, DISCARD in the SCAN_LIMIT end cycle", '0);
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    automatic int seed = plusarg_int("seed", 7);
    automatic string name = plusarg_string("test", "all");
    rng = new(longint'(seed));
    errors = 0;
    stall_percent = 20;
    go = 1'b0;
    go_buffer = 1'b0;
    go_reuse = 1'b0;
    abort = 1'b0;
    discard = '0;
    fill_set = '0;
    fill_len = '0;
    live_cfg = '0;

    u_clock.reset(4);
    cycles(3);

    if (name == "all" || name == "random") test_random(60);
    if (name == "all" || name == "continue") test_continue();
    if (name == "all" || name == "cancel") test_cancel(10);
    if (name == "all" || name == "stop") test_stop(30);
    if (name == "all" || name == "hold") test_hold();

    stall_percent = 0;
    cycles(20);
    if (skipped_sum != skipped_expected) begin
      fail($sformatf(
           "CNT_SKIPPED increments sum to %0d, end records to %0d", skipped_sum, skipped_expected));
    end
    $display("tb_sched_scan: %0d end records checked", records.size());
    if (errors == 0) $display("tb_sched_scan: PASS");
    else $display("tb_sched_scan: FAIL %0d errors", errors);
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// tb_crc_lag.sv : bng_crc under fast-leaf traffic against a reference
// ============================================================================

module tb_crc_lag;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;
  import bng_tables_pkg::IIL_PATTERN_MAX;

  localparam int unsigned LagLimit = 13;
  localparam int unsigned Poly = 32'h1B2B117;

  typedef logic [CRC_LEN-1:0] syndrome_t;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic clk;
  logic rst_ni;

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_ni)
  );

  logic                              dec_start;
  core_job_t                         dec_job;
  logic                              sel_valid;
  sel_bcast_t                        sel;
  logic                              leaf_valid;
  leaf_info_t                        leaf;
  logic                              flag_valid;
  logic                              all_flagged;
  logic                              dec_end;
  logic                              early;
  metric_t                   [L-1:0] metrics;
  logic                      [L-1:0] active;
  logic                              final_wait;
  logic                              dec_release;
  logic                              result_valid;
  core_result_t                      result;
  bng_crc_pkg::crc_residue_t         residue;
  logic                              result_ready;

  bng_crc #(
      .Build(BUILD_UE)
  ) u_crc (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .dec_start_i   (dec_start),
      .dec_job_i     (dec_job),
      .sel_valid_i   (sel_valid),
      .sel_i         (sel),
      .leaf_valid_i  (leaf_valid),
      .leaf_i        (leaf),
      .flag_valid_o  (flag_valid),
      .all_flagged_o (all_flagged),
      .dec_end_i     (dec_end),
      .early_i       (early),
      .metrics_i     (metrics),
      .active_i      (active),
      .final_wait_o  (final_wait),
      .dec_release_o (dec_release),
      .result_valid_o(result_valid),
      .result_o      (result),
      .residue_o     (residue),
      .result_ready_i(result_ready)
  );

  // The residue is zero in the ue build and checked by the scan bench
  logic unused_residue;

  assign unused_residue = ^{residue, dec_release};

  // ==========================================================================
  // Reference: CRC rules of the algorithm document, sections 10 and 11
  // ==========================================================================

  syndrome_t         xm         [K_MAX + CRC_LEN];
  int                pi         [          K_MAX];
  int                code_a;
  int                code_k;
  rnti_table_t       rntis;

  syndrome_t         ref_syn    [              L];
  logic        [3:0] ref_mask   [              L];
  bit                ref_flag   [              L];
  bit                ref_u      [              L] [K_MAX];
  int                ref_active;
  bit                ref_early;

  function automatic void build_xm();
    logic [CRC_LEN:0] value = 1;
    for (int m = 0; m < K_MAX + CRC_LEN; m++) begin
      xm[m] = value[CRC_LEN-1:0];
      value = value << 1;
      if (value[CRC_LEN]) value = value ^ (CRC_LEN + 1)'(Poly);
    end
  endfunction

  // Entries of the pattern that are at least 164 - K, in table order
  function automatic void build_pi(int k);
    int j = 0;
    for (int t = 0; t < K_MAX; t++) begin
      if (int'(IIL_PATTERN_MAX[t]) >= K_MAX - k) begin
        pi[j] = int'(IIL_PATTERN_MAX[t]) - (K_MAX - k);
        j++;
      end
    end
    if (j != k) $fatal(1, "tb_crc_lag: %0d map entries for K = %0d", j, k);
  endfunction

  function automatic syndrome_t seed(int a);
    syndrome_t value = '0;
    for (int m = a + CRC_LEN; m < a + 2 * CRC_LEN; m++) value ^= xm[m];
    return value;
  endfunction

  function automatic void ref_start();
    for (int s = 0; s < L; s++) begin
      ref_syn[s]  = seed(code_a);
      ref_mask[s] = rntis.valid;
      ref_flag[s] = 1'b0;
    end
    ref_active = 1;
    ref_early  = 1'b0;
  endfunction

  function automatic void ref_select(logic [L-1:0][SLOT_W-1:0] parent, int count);
    syndrome_t       syn [L];
    logic      [3:0] mask[L];
    bit              flag[L];
    bit              u   [L] [K_MAX];
    syn  = ref_syn;
    mask = ref_mask;
    flag = ref_flag;
    u    = ref_u;
    for (int s = 0; s < L; s++) begin
      ref_syn[s]  = syn[parent[s]];
      ref_mask[s] = mask[parent[s]];
      ref_flag[s] = flag[parent[s]];
      ref_u[s]    = u[parent[s]];
    end
    ref_active = count;
  endfunction

  // Returns whether every active path is flagged at the end of the leaf
  function automatic bit ref_leaf(int first, int count, logic [L-1:0][LEAF_INFO_MAX-1:0] bits);
    bit all = 1'b1;
    for (int s = 0; s < L; s++) begin
      for (int j = first; j < first + count; j++) begin
        ref_u[s][j] = bits[s][j-first];
        if (pi[j] < code_a && ref_u[s][j]) ref_syn[s] ^= xm[code_a+23-pi[j]];
      end
      for (int k = 0; k < CRC_LEN; k++) begin
        for (int j = first; j < first + count; j++) begin
          if (pi[j] == code_a + k) begin
            bit c = ref_u[s][j];
            bit r = c ^ ref_syn[s][23-k];
            if (k < 8) begin
              if (r) ref_flag[s] = 1'b1;
            end else begin
              for (int q = 0; q < NUM_RNTI; q++) begin
                if (rntis.value[q][15-(k-8)] != r) ref_mask[s][q] = 1'b0;
              end
              if (ref_mask[s] == '0) ref_flag[s] = 1'b1;
            end
          end
        end
      end
      if (s < ref_active) all &= ref_flag[s];
    end
    if (all) ref_early = 1'b1;
    return ref_early;
  endfunction

  function automatic core_result_t ref_result(job_t job, metric_t [L-1:0] metric);
    core_result_t expected = '0;
    int           chosen = -1;
    int           other = -1;
    int           margin;

    expected.job   = job;
    expected.early = ref_early;
    if (ref_early) return expected;

    for (int s = 0; s < ref_active; s++) begin
      if (!ref_flag[s] && (chosen < 0 || metric[s] < metric[chosen])) chosen = s;
    end
    if (chosen < 0) return expected;
    for (int s = 0; s < ref_active; s++) begin
      if (s != chosen && (other < 0 || metric[s] < metric[other])) other = s;
    end

    margin = (other < 0) ? 32767 : int'(metric[other]) - int'(metric[chosen]);
    if (margin > 32767) margin = 32767;
    if (margin < -32768) margin = -32768;
    expected.detected = 1'b1;
    expected.margin   = margin_t'(margin);
    for (int q = NUM_RNTI - 1; q >= 0; q--) begin
      if (ref_mask[chosen][q]) begin
        expected.rnti_slot = 2'(q);
        expected.rnti      = rntis.value[q];
      end
    end
    for (int j = 0; j < code_k; j++) begin
      if (pi[j] < code_a) expected.payload[pi[j]] = ref_u[chosen][j];
    end
    return expected;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {bit flagged;} leaf_record_t;

  leaf_record_t leaf_queue    [$];
  longint       leaf_cycles   [$];
  core_result_t result_queue  [$];
  bng_rng       rng;
  longint       cycle;
  int           seed_value;
  int           decodes;
  int           checked;
  int           leaves;
  int           detections;
  int           early_count;
  int           most_lag;
  int           lagged;
  int           resets;
  int           raised;
  int           pushed;
  int           dropped;

  // all_flagged_o may be high only once the reference has flagged every
  // path of the decode, and no longer after a reset or a decode start
  bit           flag_allowed;
  bit           start_sampled;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string where(logic in_reset_n);
    if (in_reset_n === 1'b1) return "in a decode";
    return "in reset";
  endfunction

  function automatic void fail(string what);
    $display("tb_crc_lag: FAIL cycle %0d seed %0d decode %0d: %s", cycle, seed_value, decodes,
             what);
    $fatal(1, "tb_crc_lag: %s", what);
  endfunction

  // Leaves are stamped with the cycle they are seen in, checks likewise
  initial begin : flag_monitor
    forever begin
      @(negedge clk);
      if (!rst_ni) begin
        flag_allowed  = 1'b0;
        start_sampled = 1'b0;
      end else if (start_sampled) begin
        flag_allowed  = 1'b0;
        start_sampled = 1'b0;
      end
      if (rst_ni && dec_start) start_sampled = 1'b1;
      if (rst_ni && leaf_valid) leaf_cycles.push_back(cycle);
      if (rst_ni && flag_valid) begin
        leaf_record_t record;
        int           lag;
        if (leaf_queue.size() == 0 || leaf_cycles.size() == 0) begin
          fail("flag_valid_o with no leaf waiting");
        end
        record = leaf_queue.pop_front();
        lag = int'(cycle - leaf_cycles.pop_front());
        if (lag < 1 || lag > int'(LagLimit))
          fail($sformatf("checks %0d cycles after the leaf", lag));
        if (lag > most_lag) most_lag = lag;
        if (lag > 1) lagged++;
        if (all_flagged !== record.flagged) begin
          fail($sformatf("all_flagged_o expected %0d seen %0d", record.flagged, all_flagged));
        end
        if (all_flagged) begin
          killed = 1'b1;
          flag_allowed = 1'b1;
        end
      end

      // Low after reset and after a decode start until every path is flagged.
      // The clock's first falling edge comes at time zero, before the reset
      // pulse has reached the flops, so it is not judged.
      AllFlaggedLow :
      assert ($time == 0 || flag_allowed || all_flagged === 1'b0)
      else
        fail({"all_flagged_o is high ", where(rst_ni), ", before the reference flags every path"});
      if (rst_ni && all_flagged === 1'b1 && !flag_valid) raised++;
    end
  end

  initial begin : result_monitor
    result_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_ni && result_valid && result_ready) begin
        core_result_t expected;
        if (result_queue.size() == 0) fail("result with no decode ended");
        expected = result_queue.pop_front();
        if (result.job !== expected.job) fail("job descriptor differs");
        if (result.early !== expected.early || result.detected !== expected.detected) begin
          fail($sformatf(
               "early/detected expected %0d/%0d seen %0d/%0d",
               expected.early,
               expected.detected,
               result.early,
               result.detected
               ));
        end
        if (expected.detected) begin
          if (result.rnti_slot !== expected.rnti_slot || result.rnti !== expected.rnti) begin
            fail($sformatf(
                 "rnti slot %0d value %04h expected, seen %0d %04h",
                 expected.rnti_slot,
                 expected.rnti,
                 result.rnti_slot,
                 result.rnti
                 ));
          end
          if (result.margin !== expected.margin) begin
            fail($sformatf("margin expected %0d seen %0d", expected.margin, result.margin));
          end
          for (int i = 0; i < int'(expected.job.a); i++) begin
            if (result.payload[i] !== expected.payload[i]) begin
              fail($sformatf("payload bit %0d expected %0d", i, expected.payload[i]));
            end
          end
          detections++;
        end else if (result.margin !== '0 || result.rnti !== '0 || result.payload !== '0) begin
          fail("a result without a detection carries a margin, RNTI or payload");
        end
        if (expected.early) early_count++;
        checked++;
      end
      @(posedge clk);
      result_ready <= rng.chance(60);
    end
  end

  // ==========================================================================
  // Walk model
  // ==========================================================================

  // Every input is written once per cycle, from this task only. Two calls
  // in one time step lost the second value under Verilator 5.052 --timing.
  task automatic drive(logic start, logic select, sel_bcast_t bcast, logic give_leaf,
                       leaf_info_t info, logic end_walk, logic end_early, metric_t [L-1:0] metric,
                       logic [L-1:0] mask);
    dec_start  <= start;
    sel_valid  <= select;
    sel        <= bcast;
    leaf_valid <= give_leaf;
    leaf       <= info;
    dec_end    <= end_walk;
    early      <= end_early;
    metrics    <= metric;
    active     <= mask;
  endtask

  task automatic idle();
    drive(1'b0, 1'b0, '0, 1'b0, '0, 1'b0, 1'b0, '0, '0);
  endtask

  // Set by the flag monitor when the walk would stop
  bit killed;

  task automatic next_cycle();
    @(posedge clk);
  endtask

  function automatic int draw_leaf_size(int left);
    int size;
    case (rng.range(
        0, 9
    ))
      0, 1, 2, 3: size = 1;
      4: size = rng.range(2, 4);
      5: size = rng.range(5, 8);
      6: size = rng.range(9, 16);
      default: size = rng.range(17, LEAF_INFO_MAX);
    endcase
    return (size < left) ? size : left;
  endfunction

  // Survivors of one round: slots below the new count, one child per true
  // path kept on the true lineage
  function automatic sel_bcast_t draw_round(ref int true_slot);
    sel_bcast_t b;
    int         next = (2 * ref_active < L) ? 2 * ref_active : L;
    b.active = L'((1 << next) - 1);
    b.choice = L'(rng.next32());
    for (int s = 0; s < L; s++) b.parent[s] = SLOT_W'(rng.range(0, ref_active - 1));
    if (true_slot >= 0) begin
      int child = rng.range(0, next - 1);
      b.parent[child] = SLOT_W'(true_slot);
      true_slot = child;
    end
    return b;
  endfunction

  task automatic run_decode();
    job_t                               job;
    metric_t [L-1:0]                    metric;
    logic    [L-1:0][LEAF_INFO_MAX-1:0] bits;
    bit                                 truth     [K_MAX];
    int                                 true_slot;
    int                                 j;
    int                                 held;
    int                                 gap;

    // Job and transmitted bits
    code_a = rng.range(A_MIN, A_MAX);
    code_k = code_a + CRC_LEN;
    build_pi(code_k);
    rntis.valid = NUM_RNTI'(rng.range(0, 15));
    for (int q = 0; q < NUM_RNTI; q++) rntis.value[q] = RNTI_W'(rng.range(0, 65535));
    job          = '0;
    job.occasion = OCC_W'(rng.next32());
    job.cand     = CAND_W'(rng.next32());
    job.a        = A_W'(code_a);
    job.rntis    = rntis;
    dec_job <= '{
        job: job,
        code: '{n_log2: LOG_N_W'(LOG_N_MAX), k: K_W'(code_k), mode: MODE_REPEAT}
    };

    // A true lineage carries a frame that passes the CRC for a valid RNTI
    true_slot = (rntis.valid != '0 && rng.chance(70)) ? 0 : -1;
    begin
      syndrome_t s = seed(code_a);
      int        q = rng.range(0, NUM_RNTI - 1);
      while (!rntis.valid[q] && rntis.valid != '0) q = rng.range(0, NUM_RNTI - 1);
      for (int i = 0; i < code_a; i++) begin
        truth[i] = rng.chance(50);
        if (truth[i]) s ^= xm[code_a+23-i];
      end
      for (int k = 0; k < CRC_LEN; k++) begin
        truth[code_a+k] = s[23-k] ^ ((k >= 8) ? rntis.value[q][15-(k-8)] : 1'b0);
      end
    end

    killed = 1'b0;
    drive(1'b1, 1'b0, '0, 1'b0, '0, 1'b0, 1'b0, '0, '0);
    ref_start();
    next_cycle();
    idle();
    next_cycle();

    // Leaves with their rounds, spaced at or above the interface's rule
    j = 0;
    while (j < code_k && !killed) begin
      int size = draw_leaf_size(code_k - j);
      int rounds = (size > L - 1) ? L - 1 : size;
      int wait_first = rng.pick('{1, 1, 1, 2, 3, 6});

      for (int r = 0; r < rounds && !killed; r++) begin
        sel_bcast_t bcast;
        leaf_info_t info = '0;
        bit         last = (r == rounds - 1);
        repeat ((r == 0) ? wait_first : rng.pick(
            '{1, 1, 1, 2}
        )) begin
          idle();
          next_cycle();
        end
        if (killed) break;

        bcast = draw_round(true_slot);
        ref_select(bcast.parent, $countones(bcast.active));
        if (last) begin
          for (int s = 0; s < L; s++) begin
            for (int b = 0; b < LEAF_INFO_MAX; b++) begin
              bit value = rng.chance(50);
              if (b < size && (s == true_slot || (rng.chance(10) && true_slot >= 0))) begin
                value = truth[pi[j+b]];
              end
              bits[s][b] = value;
            end
          end
          info.count = LEAF_INFO_W'(size);
          info.u     = bits;
          info.last  = (j + size == code_k);
          leaf_queue.push_back('{ref_leaf(j, size, bits)});
          leaves++;
          j += size;
        end
        drive(1'b0, 1'b1, bcast, last, info, 1'b0, 1'b0, '0, '0);
        next_cycle();
      end
    end

    // End of the walk, held until the result is latched
    for (int s = 0; s < L; s++) metric[s] = metric_t'(rng.range(0, 40));
    result_queue.push_back(ref_result(job, metric));
    pushed++;
    held = 0;
    forever begin
      bit latched;
      drive(1'b0, 1'b0, '0, 1'b0, '0, 1'b1, killed, metric, L'((1 << ref_active) - 1));
      @(negedge clk);
      latched = !final_wait;
      @(posedge clk);
      held++;
      if (latched) break;
      if (held > 1000) fail("final_wait_o never fell");
    end
    if (held < 4) fail($sformatf("result latched %0d cycles after dec_end_i", held));
    gap = rng.pick('{0, 0, 1, 3});
    if (gap > 0) begin
      idle();
      repeat (gap) @(posedge clk);
    end
    decodes++;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  // Reset in the middle of a decode, up to cycle limit of it. The reference
  // forgets the decode, and the inputs stay idle for a few cycles after the
  // release so that the output is seen out of reset before the next start.
  task automatic run_decode_or_reset(int limit);
    bit finished = 1'b0;
    fork : decode_or_reset
      begin
        run_decode();
        finished = 1'b1;
      end
      repeat (limit) @(posedge clk);
    join_any
    disable decode_or_reset;
    if (finished) return;

    idle();
    leaf_queue.delete();
    leaf_cycles.delete();
    dropped += result_queue.size();
    result_queue.delete();
    killed = 1'b0;
    resets++;
    u_clock.reset(rng.range(1, 4));
    repeat (rng.pick('{0, 1, 2, 5})) @(posedge clk);
  endtask

  initial begin : main
    int count;
    seed_value = plusarg_int("seed", 1);
    count      = plusarg_int("decodes", 400);
    rng        = new(longint'(seed_value));
    build_xm();
    dec_job <= '0;
    idle();
    u_clock.reset(8);
    repeat (rng.range(0, 3)) @(posedge clk);

    for (int n = 0; n < count; n++) begin
      if (rng.chance(4)) run_decode_or_reset(rng.range(1, 120));
      else run_decode();
    end
    while (result_queue.size() > 0) @(posedge clk);

    if (checked + dropped != pushed || leaf_queue.size() != 0) begin
      fail($sformatf(
           "%0d results and %0d dropped in reset of %0d decodes that ended, %0d leaves unanswered",
           checked,
           dropped,
           pushed,
           leaf_queue.size()
           ));
    end
    if (detections == 0 || early_count == 0 || lagged == 0 || resets == 0 || raised == 0) begin
      fail($sformatf(
           "%0d detections, %0d early, %0d lagging checks, %0d resets in a decode, %0d cycles of all_flagged_o after its check: a case went unexercised",
           detections,
           early_count,
           lagged,
           resets,
           raised
           ));
    end
    $display(
        "tb_crc_lag: PASS seed %0d: %0d decodes, %0d leaves, %0d detections, %0d early, %0d checks late, most lag %0d, %0d resets in a decode",
        seed_value, checked, leaves, detections, early_count, lagged, most_lag, resets);
    $finish;
  end

endmodule

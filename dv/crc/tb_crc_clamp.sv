// ============================================================================
// tb_crc_clamp.sv : margin saturation of bng_crc at the final choice
// ============================================================================

module tb_crc_clamp;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;
  import bng_tables_pkg::IIL_PATTERN_MAX;

  localparam int unsigned Poly = 32'h1B2B117;
  localparam int MarginMax = 32767;
  localparam int MarginMin = -32768;
  localparam int MetricMax = 65024;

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

  logic unused_outputs;

  assign unused_outputs = ^{residue, dec_release, flag_valid, all_flagged};

  // ==========================================================================
  // CRC of the transmitted block (algorithm document, section 10)
  // ==========================================================================

  syndrome_t xm      [K_MAX + CRC_LEN];
  int        pi      [K_MAX];
  bit        truth   [K_MAX];
  int        code_a;
  int        code_k;

  function automatic void build_xm();
    logic [CRC_LEN:0] value = 1;
    for (int m = 0; m < K_MAX + CRC_LEN; m++) begin
      xm[m] = value[CRC_LEN-1:0];
      value = value << 1;
      if (value[CRC_LEN]) value = value ^ (CRC_LEN + 1)'(Poly);
    end
  endfunction

  function automatic void build_pi(int k);
    int j = 0;
    for (int t = 0; t < K_MAX; t++) begin
      if (int'(IIL_PATTERN_MAX[t]) >= K_MAX - k) begin
        pi[j] = int'(IIL_PATTERN_MAX[t]) - (K_MAX - k);
        j++;
      end
    end
    if (j != k) $fatal(1, "tb_crc_clamp: %0d map entries for K = %0d", j, k);
  endfunction

  // Payload and CRC bits c_0 to c_(K-1) that pass for the RNTI given
  function automatic void build_truth(bng_rng rng, logic [RNTI_W-1:0] rnti);
    syndrome_t s = '0;
    for (int m = code_a + CRC_LEN; m < code_a + 2 * CRC_LEN; m++) s ^= xm[m];
    for (int i = 0; i < code_a; i++) begin
      truth[i] = rng.chance(50);
      if (truth[i]) s ^= xm[code_a+23-i];
    end
    for (int k = 0; k < CRC_LEN; k++) truth[code_a+k] = s[23-k] ^ ((k >= 8) ? rnti[15-(k-8)] : 1'b0);
  endfunction

  // ==========================================================================
  // Reference final choice (algorithm document, section 11)
  // ==========================================================================

  function automatic int expected_margin(int metric[L], bit flagged[L], output int chosen);
    int other = -1;
    int margin;
    chosen = -1;
    for (int s = 0; s < L; s++)
      if (!flagged[s] && (chosen < 0 || metric[s] < metric[chosen])) chosen = s;
    for (int s = 0; s < L; s++)
      if (s != chosen && (other < 0 || metric[s] < metric[other])) other = s;
    margin = metric[other] - metric[chosen];
    if (margin > MarginMax) margin = MarginMax;
    if (margin < MarginMin) margin = MarginMin;
    return margin;
  endfunction

  // ==========================================================================
  // One decode
  // ==========================================================================

  bng_rng rng;
  longint cycle;
  int     seed_value;
  int     checked;
  int     clamped_high;
  int     clamped_low;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    $display("tb_crc_clamp: FAIL cycle %0d seed %0d case %0d: %s", cycle, seed_value, checked, what);
    $fatal(1, "tb_crc_clamp: %s", what);
  endfunction

  task automatic drive(logic start, logic select, sel_bcast_t bcast, logic give_leaf, leaf_info_t info,
                       logic end_walk, metric_t [L-1:0] metric, logic [L-1:0] mask);
    dec_start  <= start;
    sel_valid  <= select;
    sel        <= bcast;
    leaf_valid <= give_leaf;
    leaf       <= info;
    dec_end    <= end_walk;
    early      <= 1'b0;
    metrics    <= metric;
    active     <= mask;
  endtask

  task automatic idle();
    drive(1'b0, 1'b0, '0, 1'b0, '0, 1'b0, '0, '0);
  endtask

  // A walk of single-bit leaves, each with one selection round. Slot s
  // descends from slot s mod the active count, so every slot carries the
  // transmitted bits, and the slots in flagged get CRC bit 0 inverted once
  // all eight are active. The final metrics are then presented.
  task automatic run_case(int a, bit flagged[L], int metric[L]);
    job_t                               job;
    rnti_table_t                        rntis;
    int                                 slot = rng.range(0, NUM_RNTI - 1);
    int                                 flip_j = -1;
    int                                 active_count = 1;
    int                                 chosen;
    int                                 margin;
    metric_t                   [L-1:0]  final_metric;
    logic    [L-1:0][LEAF_INFO_MAX-1:0] bits;
    core_result_t                       seen;

    code_a = a;
    code_k = a + CRC_LEN;
    build_pi(code_k);
    for (int q = 0; q < NUM_RNTI; q++) rntis.value[q] = RNTI_W'(rng.range(0, 65535));
    rntis.valid = NUM_RNTI'(1 << slot);
    build_truth(rng, rntis.value[slot]);
    for (int j = 3; j < code_k && flip_j < 0; j++) if (pi[j] == code_a) flip_j = j;
    if (flip_j < 0) $fatal(1, "tb_crc_clamp: CRC bit 0 among the first three bits at A = %0d", a);

    job          = '0;
    job.occasion = OCC_W'(rng.next32());
    job.cand     = CAND_W'(rng.next32());
    job.a        = A_W'(code_a);
    job.rntis    = rntis;
    dec_job <= '{job: job, code: '{n_log2: LOG_N_W'(LOG_N_MAX), k: K_W'(code_k), mode: MODE_REPEAT}};
    drive(1'b1, 1'b0, '0, 1'b0, '0, 1'b0, '0, '0);
    @(posedge clk);

    for (int j = 0; j < code_k; j++) begin
      sel_bcast_t bcast;
      leaf_info_t info = '0;
      int         next_count = (2 * active_count < L) ? 2 * active_count : L;
      idle();
      @(posedge clk);
      bcast.active = L'((1 << next_count) - 1);
      bcast.choice = L'(rng.next32());
      for (int s = 0; s < L; s++) begin
        bcast.parent[s] = SLOT_W'(s % active_count);
        bits[s] = '0;
        bits[s][0] = truth[pi[j]] ^ (j == flip_j && flagged[s]);
      end
      info.count = LEAF_INFO_W'(1);
      info.u     = bits;
      info.last  = j == code_k - 1;
      drive(1'b0, 1'b1, bcast, 1'b1, info, 1'b0, '0, '0);
      @(posedge clk);
      active_count = next_count;
    end

    // End of the walk, held until the result is latched
    for (int s = 0; s < L; s++) final_metric[s] = metric_t'(metric[s]);
    for (int held = 0; ; held++) begin
      bit latched;
      drive(1'b0, 1'b0, '0, 1'b0, '0, 1'b1, final_metric, '1);
      @(negedge clk);
      latched = !final_wait;
      @(posedge clk);
      if (latched) break;
      if (held > 1000) fail("final_wait_o never fell");
    end
    idle();

    for (int waited = 0; !(result_valid === 1'b1); waited++) begin
      if (waited > 1000) fail("no result after the final choice");
      @(negedge clk);
    end
    seen = result;
    @(posedge clk);

    // Expected values from the rule of the specification
    margin = expected_margin(metric, flagged, chosen);
    if (seen.job !== job) fail("job descriptor differs");
    if (seen.detected !== 1'b1 || seen.early !== 1'b0)
      fail($sformatf("detected %0d early %0d, a detection expected", seen.detected, seen.early));
    if (seen.rnti_slot !== 2'(slot) || seen.rnti !== rntis.value[slot])
      fail($sformatf("RNTI slot %0d value %04h, expected %0d %04h", seen.rnti_slot, seen.rnti, slot,
                     rntis.value[slot]));
    if (int'(seen.margin) != margin)
      fail($sformatf("margin %0d, expected %0d (chosen slot %0d, metrics %p, flagged %p)", seen.margin,
                     margin, chosen, metric, flagged));
    for (int i = 0; i < code_a; i++)
      if (seen.payload[i] !== truth[i]) fail($sformatf("payload bit %0d differs", i));
    for (int i = code_a; i < A_MAX; i++)
      if (seen.payload[i] !== 1'b0) fail($sformatf("payload bit %0d beyond A is set", i));

    $display("tb_crc_clamp: case %0d, A = %0d, chosen slot %0d at %0d, margin %0d", checked, a, chosen,
             metric[chosen], margin);
    if (margin == MarginMax) clamped_high++;
    if (margin == MarginMin) clamped_low++;
    checked++;
    repeat (rng.range(0, 3)) @(posedge clk);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Every other slot at other, the chosen slot at chosen_metric
  task automatic unflagged_case(int a, logic [SLOT_W-1:0] chosen_slot, int chosen_metric, int other);
    bit flagged[L] = '{default: 1'b0};
    int metric[L] = '{default: other};
    metric[chosen_slot] = chosen_metric;
    run_case(a, flagged, metric);
  endtask

  // Slots 4 to 7 flagged, one of them at flagged_metric, the chosen slot at
  // chosen_metric and every other slot at the largest metric
  task automatic flagged_case(int a, logic [SLOT_W-1:0] chosen_slot, int chosen_metric,
                             logic [SLOT_W-1:0] flagged_slot, int flagged_metric);
    bit flagged[L];
    int metric[L] = '{default: MetricMax};
    for (int s = 0; s < L; s++) flagged[s] = s >= L / 2;
    metric[chosen_slot] = chosen_metric;
    metric[flagged_slot] = flagged_metric;
    run_case(a, flagged, metric);
  endtask

  task automatic random_case();
    bit flagged[L];
    int metric[L];
    int unflagged = 0;
    for (int s = 0; s < L; s++) begin
      flagged[s] = rng.chance(40);
      unflagged += !flagged[s];
      metric[s] = rng.chance(30) ? rng.range(0, 40) : rng.range(0, MetricMax);
    end
    if (unflagged == 0) flagged[rng.range(0, L - 1)] = 1'b0;
    run_case(rng.pick('{A_MIN, 40, A_MAX}), flagged, metric);
  endtask

  initial begin : main
    int count;
    seed_value = plusarg_int("seed", 1);
    count      = plusarg_int("random", 40);
    rng        = new(longint'(seed_value));
    build_xm();
    dec_job      <= '0;
    result_ready <= 1'b1;
    idle();
    u_clock.reset(8);
    repeat (3) @(posedge clk);

    // Upper clamp: runner-up 32,767 above the chosen path and beyond
    unflagged_case(A_MIN, 0, 0, MarginMax);
    unflagged_case(A_MIN, 0, 0, MarginMax + 1);
    unflagged_case(A_MAX, 5, 0, MetricMax);
    unflagged_case(40, 3, 1000, 1000 + MarginMax);
    unflagged_case(40, 3, 1000, 1000 + MarginMax + 1);
    unflagged_case(A_MAX, 7, 20000, MetricMax);

    // Lower clamp: chosen path above a flagged path by 32,768 and beyond
    flagged_case(A_MIN, 2, MarginMax, 6, 0);
    flagged_case(A_MIN, 2, -MarginMin, 6, 0);
    flagged_case(40, 1, -MarginMin + 1, 4, 0);
    flagged_case(A_MAX, 0, MetricMax, 7, 0);
    flagged_case(A_MAX, 3, 40000, 5, 7231);

    for (int n = 0; n < count; n++) random_case();

    if (clamped_high < 4 || clamped_low < 3)
      fail($sformatf("%0d results at +32,767 and %0d at -32,768, the clamp cases did not reach the unit",
                     clamped_high, clamped_low));
    $display("tb_crc_clamp: PASS seed %0d: %0d final choices, %0d at +32,767, %0d at -32,768", seed_value,
             checked, clamped_high, clamped_low);
    $finish;
  end

endmodule

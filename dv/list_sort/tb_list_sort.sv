// ============================================================================
// tb_list_sort.sv : selection network against a reference sort
// ============================================================================

module tb_list_sort;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and network
  // ==========================================================================

  localparam int unsigned NumCand = 2 * L;
  localparam int unsigned SrcW = LOG_L + 1;
  localparam int unsigned Latency = 2;

  logic clk;
  logic rst_ni;

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_ni)
  );

  logic                            in_valid;
  metric_t [NumCand-1:0]           cand_metric;
  logic    [NumCand-1:0]           cand_valid;
  logic                            out_valid;
  metric_t [      L-1:0]           surv_metric;
  logic    [      L-1:0][SrcW-1:0] surv_src;
  logic    [      L-1:0]           surv_valid;

  bng_list_sort u_sort (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid),
      .cand_metric_i(cand_metric),
      .cand_valid_i (cand_valid),
      .out_valid_o  (out_valid),
      .surv_metric_o(surv_metric),
      .surv_src_o   (surv_src),
      .surv_valid_o (surv_valid)
  );

  // ==========================================================================
  // Reference selection
  // ==========================================================================

  typedef struct packed {
    logic [L-1:0]           valid;
    metric_t [L-1:0]        metric;
    logic [L-1:0][SrcW-1:0] src;
  } survivors_t;

  typedef struct {
    bit         in_valid;
    survivors_t survivors;
    int         phase;
  } stage_t;

  // Valid before invalid, then metric, then candidate index 2p + c
  function automatic bit ranks_before(int x, int y, metric_t [NumCand-1:0] metric,
                                      logic [NumCand-1:0] valid);
    if (valid[x] != valid[y]) return valid[x];
    if (metric[x] != metric[y]) return metric[x] < metric[y];
    return x < y;
  endfunction

  function automatic survivors_t reference(metric_t [NumCand-1:0] metric,
                                           logic [NumCand-1:0] valid);
    int order[NumCand];
    survivors_t survivors;

    for (int i = 0; i < NumCand; i++) order[i] = i;
    for (int i = 1; i < NumCand; i++) begin
      for (int j = i; j > 0 && ranks_before(order[j], order[j-1], metric, valid); j--) begin
        int swap = order[j];
        order[j]   = order[j-1];
        order[j-1] = swap;
      end
    end

    for (int s = 0; s < L; s++) begin
      survivors.valid[s]  = valid[order[s]];
      survivors.metric[s] = metric[order[s]];
      survivors.src[s]    = SrcW'(order[s]);
    end
    return survivors;
  endfunction

  // ==========================================================================
  // Settings and state
  // ==========================================================================

  typedef enum int {
    PhaseRandom,
    PhaseScl,
    PhaseEqual,
    PhaseTies,
    PhaseFewValid,
    PhaseExtreme,
    PhaseFlags,
    PhaseChained,
    PhaseCount
  } phase_e;

  int             seed;
  int             vectors_per_phase;
  bng_rng         rng;

  stage_t         pipeline            [         $];
  longint         cycle;
  longint         compared;
  longint         phase_compared      [PhaseCount];
  bit             started;
  phase_e         phase;

  // DR1 bookkeeping: parent flags that the network never sees
  logic   [L-1:0] parent_flag;
  longint         flagged_survivors;
  longint         flag_distinguishing;
  longint         chained_sets;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    $display("tb_list_sort: FAIL cycle %0d seed %0d phase %0d: %s", cycle, seed, phase, what);
    $fatal(1, "tb_list_sort: %s", what);
  endfunction

  // ==========================================================================
  // Output check
  // ==========================================================================

  function automatic void check_output(stage_t expected);
    survivors_t want = expected.survivors;

    if (out_valid !== expected.in_valid) begin
      fail(
          $sformatf(
          "out_valid_o %b, input two cycles earlier had in_valid_i %b", out_valid, expected.in_valid
          ));
    end
    if (!expected.in_valid) return;

    for (int s = 0; s < L; s++) begin
      if (surv_valid[s] !== want.valid[s]) begin
        fail($sformatf("survivor %0d valid expected %b seen %b", s, want.valid[s], surv_valid[s]));
      end
      if (want.valid[s] && (surv_metric[s] !== want.metric[s] || surv_src[s] !== want.src[s])) begin
        fail($sformatf(
             "survivor %0d expected metric %0d index %0d, seen metric %0d index %0d",
             s,
             want.metric[s],
             want.src[s],
             surv_metric[s],
             surv_src[s]
             ));
      end
    end
    compared++;
    phase_compared[expected.phase]++;
  endfunction

  initial begin : monitor
    forever begin
      @(negedge clk);
      if (!started) continue;
      if (!rst_ni) begin
        if (out_valid !== 1'b0) fail("out_valid_o high in reset");
        pipeline.delete();
      end else begin
        stage_t entry;
        entry.in_valid  = in_valid;
        entry.survivors = reference(cand_metric, cand_valid);
        entry.phase     = int'(phase);
        pipeline.push_back(entry);
        if (pipeline.size() > Latency) check_output(pipeline.pop_front());
        else if (out_valid !== 1'b0) fail("out_valid_o high with no input since reset");
      end
    end
  end

  // ==========================================================================
  // L-smallest property
  // ==========================================================================

  // Checked on the candidates of two cycles earlier without sorting them:
  // min(L, valid) survivors, each a distinct valid candidate with its own
  // metric, in strict (metric, index) order, and no valid candidate left out
  // that comes before the last survivor.
  metric_t [NumCand-1:0] held_metric_q [Latency];
  logic    [NumCand-1:0] held_valid_q  [Latency];

  always_ff @(posedge clk) begin
    held_metric_q[0] <= cand_metric;
    held_valid_q[0]  <= cand_valid;
    for (int d = 1; d < Latency; d++) begin
      held_metric_q[d] <= held_metric_q[d-1];
      held_valid_q[d]  <= held_valid_q[d-1];
    end
  end

  function automatic bit l_smallest(metric_t [NumCand-1:0] metric, logic [NumCand-1:0] valid,
                                    metric_t [L-1:0] out_metric, logic [L-1:0][SrcW-1:0] out_src,
                                    logic [L-1:0] out_kept);
    int valid_count = $countones(valid);
    int kept = (valid_count < L) ? valid_count : L;
    logic [NumCand-1:0] taken = '0;

    for (int s = 0; s < L; s++) begin
      if (out_kept[s] != (s < kept)) return 1'b0;
      if (!out_kept[s]) continue;
      if (!valid[out_src[s]] || taken[out_src[s]]) return 1'b0;
      if (out_metric[s] != metric[out_src[s]]) return 1'b0;
      if (s > 0 && {out_metric[s-1], out_src[s-1]} >= {out_metric[s], out_src[s]}) return 1'b0;
      taken[out_src[s]] = 1'b1;
    end
    if (kept == 0) return 1'b1;
    for (int i = 0; i < NumCand; i++) begin
      if (valid[i] && !taken[i] &&
          {metric[i], SrcW'(i)} < {out_metric[kept-1], out_src[kept-1]}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  LSmallest :
  assert property (@(posedge clk) disable iff (!rst_ni || !started) out_valid |-> l_smallest(
      held_metric_q[Latency-1], held_valid_q[Latency-1], surv_metric, surv_src, surv_valid
  ))
  else fail("survivors are not the L smallest valid candidates");

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic metric_t any_metric();
    return metric_t'(rng.range(0, METRIC_BOUND));
  endfunction

  task automatic drive_idle();
    in_valid <= 1'b0;
    for (int i = 0; i < NumCand; i++) cand_metric[i] <= metric_t'(rng.next32());
    cand_valid <= NumCand'(rng.next32());
  endtask

  task automatic drive(metric_t [NumCand-1:0] metric, logic [NumCand-1:0] valid);
    in_valid    <= 1'b1;
    cand_metric <= metric;
    cand_valid  <= valid;
  endtask

  // Candidates as a list round makes them: active parents in slots 0 .. p-1,
  // each with its own metric plus a penalty on one of the two choices.
  task automatic make_scl(output metric_t [NumCand-1:0] metric, output logic [NumCand-1:0] valid);
    int active = rng.pick('{1, 2, 4, 8});
    valid = '0;
    for (int p = 0; p < L; p++) begin
      int base = (p == 0) ? 0 : rng.range(0, 3000);
      int penalty = rng.range(0, 127);
      bit flipped = rng.chance(50);
      metric[2*p]   = metric_t'(base + (flipped ? penalty : 0));
      metric[2*p+1] = metric_t'(base + (flipped ? 0 : penalty));
      valid[2*p]    = p < active;
      valid[2*p+1]  = p < active;
    end
  endtask

  task automatic make_vector(phase_e kind, output metric_t [NumCand-1:0] metric,
                             output logic [NumCand-1:0] valid);
    int common;
    int extremes[$] = '{0, 1, 2, 32767, 32768, METRIC_BOUND - 1, METRIC_BOUND};

    for (int i = 0; i < NumCand; i++) metric[i] = any_metric();
    valid = NumCand'(rng.next32());

    case (kind)
      PhaseRandom: ;
      PhaseScl: make_scl(metric, valid);
      PhaseEqual: begin
        case (rng.range(
            0, 2
        ))
          0: common = 0;
          1: common = METRIC_BOUND;
          default: common = rng.range(1, METRIC_BOUND - 1);
        endcase
        for (int i = 0; i < NumCand; i++) metric[i] = metric_t'(common);
        valid = rng.chance(50) ? '1 : NumCand'(rng.next32());
      end
      PhaseTies: begin
        common = rng.range(0, METRIC_BOUND - 2);
        for (int i = 0; i < NumCand; i++) metric[i] = metric_t'(common + rng.range(0, 2));
        valid = rng.chance(50) ? '1 : NumCand'(rng.next32());
      end
      PhaseFewValid: begin
        // Invalid candidates hold the smaller metrics, so ranking them first shows
        valid = '0;
        for (int i = 0; i < NumCand; i++) metric[i] = metric_t'(rng.range(0, 50));
        repeat (rng.range(
            0, 3
        )) begin
          int pick = rng.range(0, NumCand - 1);
          valid[pick]  = 1'b1;
          metric[pick] = metric_t'(rng.range(40, METRIC_BOUND));
        end
      end
      PhaseExtreme: begin
        for (int i = 0; i < NumCand; i++) metric[i] = metric_t'(rng.pick(extremes));
        valid = rng.chance(50) ? '1 : NumCand'(rng.next32());
      end
      PhaseFlags: begin
        make_scl(metric, valid);
        parent_flag = L'(rng.next32());
        if (rng.chance(50)) begin
          // Flagged parents hold the best metrics
          for (int p = 0; p < L; p++) begin
            if (parent_flag[p]) begin
              metric[2*p]   = metric_t'(rng.range(0, 20));
              metric[2*p+1] = metric_t'(rng.range(0, 20));
            end
          end
        end
      end
      default: fail("unknown phase");
    endcase
  endtask

  // ==========================================================================
  // DR1: flagged paths compete
  // ==========================================================================

  // The network has no flag input, so selection may depend only on metric and
  // index. A selection that dropped flagged parents is worked out beside the
  // reference, and the vectors where the two differ are counted, to show that
  // this phase would catch such a network.
  function automatic void flag_bookkeeping(metric_t [NumCand-1:0] metric,
                                           logic [NumCand-1:0] valid);
    logic [NumCand-1:0] unflagged = valid;
    survivors_t plain;
    survivors_t pruned;

    for (int p = 0; p < L; p++) begin
      if (parent_flag[p]) unflagged[2*p+:2] = 2'b00;
    end
    plain  = reference(metric, valid);
    pruned = reference(metric, unflagged);
    if (plain != pruned) flag_distinguishing++;
    for (int s = 0; s < L; s++) begin
      if (plain.valid[s] && parent_flag[plain.src[s][SrcW-1:1]]) flagged_survivors++;
    end
  endfunction

  // ==========================================================================
  // Chained rounds
  // ==========================================================================

  // Two interleaved chains give a new set every cycle, and each set is formed
  // in the cycle its chain's survivors appear, from their metrics plus new
  // deltas, as bng_list does for a chained request.
  task automatic run_chained(int valid_percent);
    metric_t [NumCand-1:0] metric;
    logic [NumCand-1:0] valid;

    phase = PhaseChained;
    for (int v = 0; v < vectors_per_phase; v++) begin
      @(posedge clk);
      #1;
      if (!rng.chance(valid_percent)) begin
        drive_idle();
        continue;
      end
      if (out_valid) begin
        int base = 0;
        if (surv_metric[0] > metric_t'(METRIC_BOUND - 2000)) base = int'(surv_metric[0]);
        for (int p = 0; p < L; p++) begin
          int penalty = rng.range(0, rng.chance(20) ? 1 : 127);
          bit flipped = rng.chance(50);
          metric[2*p]   = metric_t'(int'(surv_metric[p]) - base + (flipped ? penalty : 0));
          metric[2*p+1] = metric_t'(int'(surv_metric[p]) - base + (flipped ? 0 : penalty));
          valid[2*p]    = surv_valid[p];
          valid[2*p+1]  = surv_valid[p];
        end
        chained_sets++;
      end else begin
        make_scl(metric, valid);
      end
      drive(metric, valid);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  task automatic run_phase(phase_e kind, int valid_percent);
    metric_t [NumCand-1:0] metric;
    logic [NumCand-1:0] valid;

    if (kind == PhaseChained) begin
      run_chained(valid_percent);
      return;
    end
    phase = kind;
    for (int v = 0; v < vectors_per_phase; v++) begin
      @(posedge clk);
      if (!rng.chance(valid_percent)) begin
        drive_idle();
        continue;
      end
      make_vector(kind, metric, valid);
      drive(metric, valid);
      if (kind == PhaseFlags) begin
        flag_bookkeeping(metric, valid);

        // Same candidates again with the flags inverted
        @(posedge clk);
        parent_flag = ~parent_flag;
        flag_bookkeeping(metric, valid);
        drive(metric, valid);
      end
    end
  endtask

  // Reset with traffic running, then an input in the first cycle after it
  task automatic reset_under_traffic();
    metric_t [NumCand-1:0] metric;
    logic [NumCand-1:0] valid;

    for (int v = 0; v < 3; v++) begin
      @(posedge clk);
      make_vector(PhaseRandom, metric, valid);
      drive(metric, valid);
    end
    @(posedge clk);
    make_vector(PhaseRandom, metric, valid);
    drive(metric, valid);
    u_clock.reset(rng.range(1, 4));
    make_vector(PhaseTies, metric, valid);
    drive(metric, valid);
  endtask

  initial begin : main
    seed              = plusarg_int("seed", 1);
    vectors_per_phase = plusarg_int("vectors", 20000);
    rng               = new(longint'(seed));
    started           = 1'b0;
    phase             = PhaseRandom;
    parent_flag       = '0;

    drive_idle();
    u_clock.reset(4);
    started = 1'b1;

    // Back-to-back inputs in every phase, then with gaps
    for (int kind = 0; kind < PhaseCount; kind++) begin
      run_phase(phase_e'(kind), 100);
      reset_under_traffic();
      run_phase(phase_e'(kind), 60);
    end

    @(posedge clk);
    drive_idle();
    repeat (Latency + 2) @(posedge clk);

    for (int kind = 0; kind < PhaseCount; kind++) begin
      if (phase_compared[kind] == 0) fail($sformatf("phase %0d compared no output", kind));
    end
    if (chained_sets == 0) fail("no candidate set was formed from the survivors of its cycle");
    if (flag_distinguishing == 0 || flagged_survivors == 0) begin
      fail("flag phase never separated a flag-aware selection from the reference");
    end
    $display(
        "tb_list_sort: %0d outputs compared, %0d flagged survivors, %0d flag vectors where pruning would differ",
        compared, flagged_survivors, flag_distinguishing);
    $display("tb_list_sort: %0d sets formed from the survivors of their own cycle", chained_sets);
    $display("tb_list_sort: PASS seed %0d", seed);
    $finish;
  end

endmodule

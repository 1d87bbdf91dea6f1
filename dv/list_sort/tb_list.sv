// ============================================================================
// tb_list.sv : bng_list rounds against a behavioural list model
// ============================================================================

module tb_list;

  timeunit 1ps; timeprecision 1ps;

  import bng_pkg::*;
  import bng_tb_pkg::*;

  localparam int unsigned NumCand = 2 * L;
  localparam int unsigned ElemLog = $clog2(LANE_ELEMS);
  localparam int unsigned ChunkW = LOG_N_MAX - 1 - ElemLog;
  localparam int unsigned TopStage = LOG_N_MAX - 1;
  localparam int unsigned StageBits = 2 ** TopStage;
  localparam int unsigned ChunkMax = 2 ** ChunkW - 1;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic clk;
  logic rst_ni;

  bng_tb_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_ni)
  );

  logic                                        dec_start;
  logic                                        req_valid;
  list_req_t                                   req;
  logic                                        req_ready;
  logic                                        sel_valid;
  sel_bcast_t                                  sel;
  logic                                        psum_we;
  logic       [LOG_N_W-1:0]                    psum_leaf_log;
  logic       [LOG_N_W-1:0]                    psum_level;
  logic       [      L-1:0][LEAF_INFO_MAX-1:0] psum_x;
  logic       [LOG_N_W-1:0]                    psum_rd_stage;
  logic       [ ChunkW-1:0]                    psum_rd_chunk;
  logic       [      L-1:0][   LANE_ELEMS-1:0] psum_rd;
  metric_t    [      L-1:0]                    metrics;
  logic       [      L-1:0]                    active;
  logic                                        trace_valid;
  sel_bcast_t                                  trace_sel;
  metric_t    [      L-1:0]                    trace_metrics;

  bng_list u_list (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .dec_start_i     (dec_start),
      .list_req_valid_i(req_valid),
      .list_req_i      (req),
      .list_req_ready_o(req_ready),
      .sel_valid_o     (sel_valid),
      .sel_o           (sel),
      .psum_we_i       (psum_we),
      .psum_leaf_log_i (psum_leaf_log),
      .psum_level_i    (psum_level),
      .psum_x_i        (psum_x),
      .psum_rd_stage_i (psum_rd_stage),
      .psum_rd_chunk_i (psum_rd_chunk),
      .psum_rd_o       (psum_rd),
      .metrics_o       (metrics),
      .active_o        (active),
      .trace_valid_o   (trace_valid),
      .trace_sel_o     (trace_sel),
      .trace_metrics_o (trace_metrics)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Metrics as the list holds them (renormalized after every round), and the
  // running sum of every penalty a path has taken, which bounds the stimulus
  // the way the decoding algorithm does.
  typedef struct {
    bit active[L];
    int metric[L];
    int total[L];
  } paths_t;

  typedef struct {
    paths_t paths;
    int     parent[L];
    int     choice[L];
  } round_t;

  typedef struct {
    bit        valid;
    list_req_t req;
  } offer_t;

  paths_t                 now;
  bit                     in_flight;
  longint                 broadcast_cycle;
  paths_t                 flight_source;  // parents of the round in flight
  round_t                 flight;
  bit                     trace_due;
  round_t                 trace_round;

  logic   [StageBits-1:0] sums                                             [L][TopStage+1];
  bit                     sums_known                                       [L][TopStage+1];

  offer_t                 offer;
  bit                     offer_waited;

  // ==========================================================================
  // Settings and counters
  // ==========================================================================

  typedef enum int {
    DeltaSmall,
    DeltaTies,
    DeltaLarge,
    DeltaNearBound
  } delta_mode_e;

  int          seed;
  int          cycles_to_run;
  int          reset_every;
  bng_rng      rng;
  longint      cycle;
  delta_mode_e delta_mode;

  longint      count_unchained;
  longint      count_chained;
  longint      count_chained_waited;
  longint      count_unchained_waited;
  longint      count_add;
  longint      count_broadcast;
  longint      count_write_at_broadcast;
  longint      count_near_bound;
  longint      count_tied;
  longint      count_resets;
  longint      count_reads;

  function automatic void fail(string what);
    $display("tb_list: FAIL cycle %0d seed %0d: %s", cycle, seed, what);
    $fatal(1, "tb_list: %s", what);
  endfunction

  // ==========================================================================
  // Selection model
  // ==========================================================================

  // Candidates in the order of the tie rule: metric, then parent slot, then
  // choice
  function automatic bit candidate_first(int metric_a, int parent_a, int choice_a, int metric_b,
                                         int parent_b, int choice_b);
    if (metric_a != metric_b) return metric_a < metric_b;
    if (parent_a != parent_b) return parent_a < parent_b;
    return choice_a < choice_b;
  endfunction

  // One round from the parents, with deltas looked up per parent. The
  // candidates are kept as unsorted lists and the smallest is taken L times.
  function automatic round_t select_round(paths_t parents, int delta0[L], int delta1[L]);
    round_t result;
    int metric[$];
    int total[$];
    int parent[$];
    int choice[$];
    int best;
    int base;

    for (int p = 0; p < L; p++) begin
      if (!parents.active[p]) continue;
      for (int c = 0; c < 2; c++) begin
        int delta = (c == 0) ? delta0[p] : delta1[p];
        metric.push_back(parents.metric[p] + delta);
        total.push_back(parents.total[p] + delta);
        parent.push_back(p);
        choice.push_back(c);
      end
    end

    for (int i = 0; i < L; i++) begin
      result.paths.active[i] = 1'b0;
      result.paths.metric[i] = 0;
      result.paths.total[i]  = 0;
      result.parent[i]       = 0;
      result.choice[i]       = 0;
      if (metric.size() == 0) continue;
      best = 0;
      for (int k = 1; k < metric.size(); k++) begin
        if (candidate_first(
                metric[k], parent[k], choice[k], metric[best], parent[best], choice[best]
            )) begin
          best = k;
        end
      end
      result.paths.active[i] = 1'b1;
      result.paths.metric[i] = metric[best];
      result.paths.total[i]  = total[best];
      result.parent[i]       = parent[best];
      result.choice[i]       = choice[best];
      metric.delete(best);
      total.delete(best);
      parent.delete(best);
      choice.delete(best);
    end

    base = result.paths.metric[0];
    for (int i = 0; i < L; i++) begin
      if (result.paths.active[i]) result.paths.metric[i] -= base;
    end
    return result;
  endfunction

  // ==========================================================================
  // Partial-sum model
  // ==========================================================================

  // Combine a leaf's codeword upward: beta_v = (beta_l XOR beta_r, beta_r)
  // with beta_l the stored left child, and store it at the given stage.
  function automatic void write_sums(int leaf_log, int level, logic [L-1:0][LEAF_INFO_MAX-1:0] x);
    for (int k = 0; k < L; k++) begin
      logic [StageBits-1:0] beta = '0;
      bit known = 1'b1;
      for (int i = 0; i < 2 ** leaf_log; i++) beta[i] = x[k][i%LEAF_INFO_MAX];
      for (int j = leaf_log + 1; j <= level; j++) begin
        int half = 2 ** (j - 1);
        for (int i = half; i < 2 * half; i++) beta[i] = beta[i-half];
        for (int i = 0; i < half; i++) beta[i] = sums[k][j-1][i] ^ beta[i];
        known &= sums_known[k][j-1];
      end
      for (int i = 0; i < 2 ** level; i++) sums[k][level][i] = beta[i];
      sums_known[k][level] = known;
    end
  endfunction

  function automatic void permute_sums(int parent[L]);
    logic [StageBits-1:0] old_sums[L][TopStage+1] = sums;
    bit old_known[L][TopStage+1] = sums_known;
    for (int k = 0; k < L; k++) begin
      sums[k]       = old_sums[parent[k]];
      sums_known[k] = old_known[parent[k]];
    end
  endfunction

  function automatic void forget_sums();
    for (int k = 0; k < L; k++) begin
      for (int j = 0; j <= TopStage; j++) sums_known[k][j] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic void check_state();
    bit want_broadcast = in_flight && (broadcast_cycle == cycle);

    if (sel_valid !== want_broadcast) begin
      fail($sformatf("sel_valid_o %b, model expects %b", sel_valid, want_broadcast));
    end
    if (want_broadcast) begin
      for (int i = 0; i < L; i++) begin
        if (sel.active[i] !== flight.paths.active[i]) begin
          fail($sformatf(
               "broadcast slot %0d active %b, model %b", i, sel.active[i], flight.paths.active[i]));
        end
        if (flight.paths.active[i] && (int'(sel.parent[i]) != flight.parent[i] ||
                                       int'(sel.choice[i]) != flight.choice[i])) begin
          fail($sformatf(
               "broadcast slot %0d parent %0d choice %0d, model %0d %0d",
               i,
               sel.parent[i],
               sel.choice[i],
               flight.parent[i],
               flight.choice[i]
               ));
        end
      end
    end

    for (int i = 0; i < L; i++) begin
      if (active[i] !== now.active[i]) begin
        fail($sformatf("active_o[%0d] %b, model %b", i, active[i], now.active[i]));
      end
      if (now.active[i] && int'(metrics[i]) != now.metric[i]) begin
        fail($sformatf("metrics_o[%0d] %0d, model %0d", i, metrics[i], now.metric[i]));
      end
    end

    if (trace_valid !== trace_due) begin
      fail($sformatf("trace_valid_o %b, model expects %b", trace_valid, trace_due));
    end
    if (trace_due) begin
      for (int i = 0; i < L; i++) begin
        if (trace_sel.active[i] !== trace_round.paths.active[i] ||
            (trace_round.paths.active[i] &&
             (int'(trace_sel.parent[i]) != trace_round.parent[i] ||
              int'(trace_sel.choice[i]) != trace_round.choice[i] ||
              int'(trace_metrics[i]) != trace_round.paths.metric[i]))) begin
          fail($sformatf("trace slot %0d differs from the model's round", i));
        end
      end
    end
  endfunction

  function automatic void check_ready_and_read();
    bit broadcast_now = in_flight && (broadcast_cycle == cycle);
    bit chained = req.chain && (req.op == LIST_OP_SELECT);
    bit want_ready = chained ? broadcast_now : !in_flight;

    if (req_ready !== want_ready) begin
      fail($sformatf(
           "list_req_ready_o %b for a %s request, model expects %b",
           req_ready,
           chained ? "chained" : "unchained",
           want_ready
           ));
    end

    for (int k = 0; k < L; k++) begin
      if (!now.active[k]) continue;
      for (int e = 0; e < LANE_ELEMS; e++) begin
        int index = LANE_ELEMS * int'(psum_rd_chunk) + e;
        bit want = 1'b0;
        if (int'(psum_rd_stage) <= TopStage && index < 2 ** int'(psum_rd_stage)) begin
          if (!sums_known[k][psum_rd_stage]) continue;
          want = sums[k][psum_rd_stage][index];
        end
        if (psum_rd[k][e] !== want) begin
          fail($sformatf(
               "psum_rd_o slot %0d stage %0d chunk %0d bit %0d is %b, model %b",
               k,
               psum_rd_stage,
               psum_rd_chunk,
               e,
               psum_rd[k][e],
               want
               ));
        end
      end
    end
    count_reads++;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int draw_delta(int total);
    int room = METRIC_BOUND - total;
    int limit;
    case (delta_mode)
      DeltaTies: limit = 1;
      DeltaLarge: limit = 30000;
      default: limit = 127;
    endcase
    if (room < limit) limit = room;
    return rng.range(0, limit);
  endfunction

  // Deltas of a single bit or a flip: one choice free, the other penalized
  function automatic void draw_pair(int total, output metric_t delta0, output metric_t delta1);
    metric_t penalty = metric_t'(draw_delta(total));
    if (rng.chance(50)) begin
      delta0 = '0;
      delta1 = penalty;
    end else begin
      delta0 = penalty;
      delta1 = '0;
    end
    if (rng.chance(10)) delta0 = metric_t'(draw_delta(total));
  endfunction

  // A request offered while a round is in flight is taken after its
  // broadcast, so it is drawn for the slots of that round.
  function automatic list_req_t unchained_request(bit add);
    list_req_t request = '0;
    paths_t target = in_flight ? flight.paths : now;
    request.op = add ? LIST_OP_ADD : LIST_OP_SELECT;
    for (int p = 0; p < L; p++) begin
      metric_t delta0;
      metric_t delta1;
      if (!target.active[p]) continue;
      if (add) begin
        delta0 = metric_t'(draw_delta(target.total[p]));
        delta1 = '0;
        // Every slot but the best is taken to just under the bound
        if (delta_mode == DeltaNearBound && p != 0) begin
          int room = METRIC_BOUND - target.total[p];
          delta0 = metric_t'((room > 1000) ? room - rng.range(0, 1000) : 0);
        end
      end else begin
        draw_pair(target.total[p], delta0, delta1);
      end
      request.delta0[p] = delta0;
      request.delta1[p] = delta1;
    end
    return request;
  endfunction

  // Entry 2p + c belongs to candidate (p, c) of the round in flight, whose
  // running sum is its parent's plus that round's delta.
  int flight_delta0[L];
  int flight_delta1[L];

  function automatic list_req_t chained_request();
    list_req_t request = '0;
    request.op    = LIST_OP_SELECT;
    request.chain = 1'b1;
    for (int p = 0; p < L; p++) begin
      if (!flight_source.active[p]) continue;
      for (int c = 0; c < 2; c++) begin
        int total = flight_source.total[p] + ((c == 0) ? flight_delta0[p] : flight_delta1[p]);
        metric_t delta0;
        metric_t delta1;
        draw_pair(total, delta0, delta1);
        request.delta0[2*p+c] = delta0;
        request.delta1[2*p+c] = delta1;
      end
    end
    return request;
  endfunction

  // Payload while valid is low, so that ready is seen for both kinds
  function automatic list_req_t idle_request();
    list_req_t request;
    request.op    = list_op_e'(rng.range(0, 3));
    request.chain = rng.chance(50);
    for (int e = 0; e < NumCand; e++) begin
      request.delta0[e] = metric_t'(rng.next32());
      request.delta1[e] = metric_t'(rng.next32());
    end
    return request;
  endfunction

  function automatic int min_room();
    int room = METRIC_BOUND;
    for (int p = 0; p < L; p++) begin
      if (now.active[p] && METRIC_BOUND - now.total[p] < room) room = METRIC_BOUND - now.total[p];
    end
    return room;
  endfunction

  // Inputs of one cycle. A request that was not taken is offered again
  // unchanged. A chained request is offered only while a round is in flight.
  task automatic drive_cycle();
    bit broadcast_now = in_flight && (broadcast_cycle == cycle);

    dec_start = 1'b0;
    psum_we   = 1'b0;

    if (!offer.valid) begin
      offer_waited = 1'b0;
      if (in_flight && rng.chance(broadcast_now ? 75 : 40)) begin
        offer.valid = 1'b1;
        offer.req   = chained_request();
      end else if (!in_flight && (min_room() < 300 || rng.chance(2))) begin
        dec_start = 1'b1;
        delta_mode = delta_mode_e
            '(rng.pick('{DeltaSmall, DeltaSmall, DeltaTies, DeltaLarge, DeltaNearBound}));
      end else if (rng.chance(in_flight ? 10 : 60)) begin
        offer.valid = 1'b1;
        offer.req   = unchained_request(rng.chance(20));
      end
    end else begin
      offer_waited = 1'b1;
    end

    req_valid = offer.valid;
    req       = offer.valid ? offer.req : idle_request();

    // Partial sums: writes at any time, including broadcast cycles
    if (rng.chance(30)) begin
      int level = rng.range(0, TopStage);
      int leaf_log = rng.range(0, level);
      psum_we = 1'b1;
      psum_level = LOG_N_W'(level);
      psum_leaf_log = LOG_N_W'(leaf_log);
      for (int k = 0; k < L; k++) begin
        psum_x[k] = {rng.next32()};
        if (leaf_log > $clog2(LEAF_INFO_MAX)) psum_x[k] = rng.chance(50) ? '1 : '0;
      end
    end else begin
      psum_level    = LOG_N_W'(rng.next32());
      psum_leaf_log = LOG_N_W'(rng.next32());
      for (int k = 0; k < L; k++) psum_x[k] = {rng.next32()};
    end
    psum_rd_stage = LOG_N_W'(rng.range(0, TopStage + 1));
    psum_rd_chunk = ChunkW'(rng.range(0, ChunkMax));
  endtask

  // ==========================================================================
  // Model step at the clock edge
  // ==========================================================================

  task automatic step_model();
    bit broadcast_now = in_flight && (broadcast_cycle == cycle);
    bit chained = req.chain && (req.op == LIST_OP_SELECT);
    bit accept = req_valid && (chained ? broadcast_now : !in_flight);
    paths_t parents;
    int delta0[L];
    int delta1[L];

    trace_due = 1'b0;

    // Broadcast: new slots, then the partial-sum write in the new order
    if (broadcast_now) begin
      now         = flight.paths;
      trace_due   = 1'b1;
      trace_round = flight;
      permute_sums(flight.parent);
      in_flight = 1'b0;
      count_broadcast++;
      if (psum_we) count_write_at_broadcast++;
    end
    if (psum_we) write_sums(int'(psum_leaf_log), int'(psum_level), psum_x);

    if (dec_start) begin
      for (int p = 0; p < L; p++) begin
        now.active[p] = (p == 0);
        now.metric[p] = 0;
        now.total[p]  = 0;
      end
    end

    if (!accept) return;
    offer.valid = 1'b0;

    if (req.op == LIST_OP_ADD) begin
      for (int p = 0; p < L; p++) begin
        if (!now.active[p]) continue;
        now.metric[p] += int'(req.delta0[p]);
        now.total[p] += int'(req.delta0[p]);
      end
      count_add++;
      return;
    end

    // The parents are the slots as they stand after this edge's broadcast,
    // and a chained request looks its deltas up by source candidate.
    parents = now;
    for (int p = 0; p < L; p++) begin
      int entry = chained ? 2 * trace_round.parent[p] + trace_round.choice[p] : p;
      delta0[p] = int'(req.delta0[entry]);
      delta1[p] = int'(req.delta1[entry]);
    end
    flight_source = parents;
    for (int p = 0; p < L; p++) begin
      flight_delta0[p] = delta0[p];
      flight_delta1[p] = delta1[p];
      if (parents.active[p] && (parents.metric[p] + delta0[p] > METRIC_BOUND - 1000 ||
                                parents.metric[p] + delta1[p] > METRIC_BOUND - 1000)) begin
        count_near_bound++;
      end
    end
    flight          = select_round(parents, delta0, delta1);
    in_flight       = 1'b1;
    broadcast_cycle = cycle + 2;
    for (int i = 1; i < L; i++) begin
      if (flight.paths.active[i] && flight.paths.metric[i] == flight.paths.metric[i-1]) begin
        count_tied++;
        break;
      end
    end
    if (chained) begin
      count_chained++;
      if (offer_waited) count_chained_waited++;
    end else begin
      count_unchained++;
      if (offer_waited) count_unchained_waited++;
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic model_reset();
    for (int p = 0; p < L; p++) begin
      now.active[p] = 1'b0;
      now.metric[p] = 0;
      now.total[p]  = 0;
    end
    in_flight   = 1'b0;
    trace_due   = 1'b0;
    offer.valid = 1'b0;
    forget_sums();
  endtask

  // Reset in mid-traffic, then a decode start in the first cycle after it
  task automatic reset_under_traffic();
    @(negedge clk);
    req_valid = 1'b1;
    u_clock.reset(rng.range(1, 3));
    model_reset();
    cycle     = cycle + 1;
    dec_start = 1'b1;
    req_valid = 1'b0;
    psum_we   = 1'b0;
    @(negedge clk);
    step_model();
    count_resets++;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin : main
    seed          = plusarg_int("seed", 1);
    cycles_to_run = plusarg_int("cycles", 30000);
    reset_every   = (cycles_to_run >= 4) ? cycles_to_run / 4 : 1;
    rng           = new(longint'(seed) + 64'd17);
    cycle         = 0;
    delta_mode    = DeltaSmall;

    dec_start     = 1'b0;
    req_valid     = 1'b0;
    req           = '0;
    psum_we       = 1'b0;
    psum_x        = '0;
    psum_level    = '0;
    psum_leaf_log = '0;
    psum_rd_stage = '0;
    psum_rd_chunk = '0;
    model_reset();
    u_clock.reset(4);

    // First cycle after reset starts a decode
    dec_start = 1'b1;
    @(negedge clk);
    step_model();

    for (int t = 0; t < cycles_to_run; t++) begin
      @(negedge clk);
      cycle++;
      check_state();
      drive_cycle();
      #1;
      check_ready_and_read();
      step_model();
      if (t % reset_every == reset_every - 1) reset_under_traffic();
    end

    $display("tb_list: %0d cycles, %0d broadcasts, %0d partial-sum reads checked", cycles_to_run,
             count_broadcast, count_reads);
    $display(
        "tb_list: %0d chained rounds (%0d offered early), %0d unchained (%0d waited), %0d adds",
        count_chained, count_chained_waited, count_unchained, count_unchained_waited, count_add);
    $display(
        "tb_list: %0d near-bound rounds, %0d tied rounds, %0d writes at a broadcast, %0d resets",
        count_near_bound, count_tied, count_write_at_broadcast, count_resets);
    if (count_chained == 0 || count_chained_waited == 0 || count_unchained == 0 ||
        count_unchained_waited == 0 || count_add == 0 || count_write_at_broadcast == 0 ||
        count_near_bound == 0 || count_tied == 0 || count_resets == 0) begin
      fail("a request kind or corner case was never reached");
    end
    $display("tb_list: PASS seed %0d", seed);
    $finish;
  end

endmodule

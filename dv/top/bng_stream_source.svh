// ============================================================================
// bng_stream_source.svh : AXI4-Stream source of CCE store fills
// ============================================================================

typedef enum int {
  FILL_NORMAL,
  FILL_NO_MARKER,
  FILL_CUT
} fill_mode_e;

class bng_fill;

  int              buffer;
  byte             llr[];
  fill_mode_e      mode = FILL_NORMAL;
  int              cut_beats;
  int              gap_percent = 20;

  // Progress, seen from the source
  bit              started;
  bit              done;
  int              beats_accepted;
  longint unsigned start_cycle;
  longint unsigned end_cycle;

  function new(int buffer, byte llr[]);
    this.buffer = buffer;
    this.llr = llr;
  endfunction

  function int beats();
    int total = (llr.size() + 7) / 8;
    if (mode == FILL_CUT && cut_beats < total) total = cut_beats;
    return total;
  endfunction

  // LLRs the block should take from this fill
  function int accepted_llrs();
    return llr.size() > STORE_LLRS ? STORE_LLRS : llr.size();
  endfunction

endclass

class bng_stream_source;

  virtual bng_stream_if vif;
  bng_rng               rng;
  mailbox #(bng_fill)   queue;
  bng_fill              current;
  int                   fills_sent;

  function new(virtual bng_stream_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    queue = new();
  endfunction

  function bit idle();
    return current == null && queue.num() == 0;
  endfunction

  function void send(bng_fill fill);
    void'(queue.try_put(fill));
  endfunction

  task automatic run();
    idle_beat();
    forever begin
      queue.get(current);
      drive(current);
      current = null;
      fills_sent++;
    end
  endtask

  // ==========================================================================
  // Beats
  // ==========================================================================

  local function void idle_beat();
    vif.tvalid = 1'b0;
    vif.tdata = {rng.next32(), rng.next32()};
    vif.tkeep = 8'(rng.next32());
    vif.tlast = 1'(rng.next32());
    vif.tuser = 2'(rng.next32());
  endfunction

  local task automatic drive(bng_fill fill);
    int total = fill.beats();

    for (int b = 0; b < total; b++) begin
      bit last = (b == total - 1) && fill.mode != FILL_CUT;
      int remaining = fill.llr.size() - 8 * b;

      while (fill.gap_percent > 0 && rng.chance(fill.gap_percent)) begin
        @(negedge vif.clk_i);
        idle_beat();
      end

      @(negedge vif.clk_i);
      vif.tvalid = 1'b1;
      for (int j = 0; j < 8; j++) begin
        vif.tdata[8*j+:8] = (8 * b + j < fill.llr.size()) ? fill.llr[8*b+j] : 8'(rng.next32());
      end
      vif.tkeep = last ? 8'((1 << (remaining > 8 ? 8 : remaining)) - 1) : 8'(rng.next32());
      vif.tlast = last;
      vif.tuser[0] = (b == 0) && fill.mode != FILL_NO_MARKER;
      vif.tuser[1] = (b == 0) ? 1'(fill.buffer) : 1'(rng.next32());

      forever begin
        #(SettlePs);
        if (vif.tready === 1'b1) break;
        @(negedge vif.clk_i);
      end

      fill.beats_accepted++;
      if (b == 0) begin
        fill.started = 1'b1;
        fill.start_cycle = vif.cycle;
      end
      if (b == total - 1) begin
        fill.done = 1'b1;
        fill.end_cycle = vif.cycle;
      end
    end

    @(negedge vif.clk_i);
    idle_beat();
  endtask

endclass

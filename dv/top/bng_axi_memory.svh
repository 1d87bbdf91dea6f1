// ============================================================================
// bng_axi_memory.svh : AXI4 memory slave holding the result ring
// ============================================================================

typedef struct {
  int unsigned     addr;
  bit [1:0]        resp;
  longint unsigned due;
} bng_bresp_t;

class bng_axi_memory;

  virtual bng_axi_if vif;
  bng_rng            rng;

  logic [127:0]      mem[int unsigned];

  // Back-pressure and error injection
  int                aw_ready_percent = 60;
  int                w_ready_percent = 60;
  int                b_delay_max = 8;
  bit [1:0]          inject[int];

  // Channels held off by the test. A nonzero w_stall_beat sets w_hold once
  // that many beats of a burst have been taken, so the burst stalls midway.
  bit                aw_hold;
  bit                w_hold;
  int                w_stall_beat;

  // Ring bounds for the address check
  bit                check_ring;
  int unsigned       ring_base;
  int unsigned       ring_size;

  // Channel state
  int unsigned       aw_addr[$];
  logic [127:0]      w_data[$];
  int                w_bursts;
  bng_bresp_t        b_queue[$];
  bit                b_active;

  // Time of the last write response of each record address
  realtime           response_time[int unsigned];

  int                bursts;
  int                committed;
  int                responses;
  int                errors_sent;

  function new(virtual bng_axi_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  // Reset with the block, so the interconnect forgets every burst
  function void reset();
    aw_addr.delete();
    w_data.delete();
    w_bursts = 0;
    b_queue.delete();
    b_active = 1'b0;
    vif.bvalid = 1'b0;
  endfunction

  function void set_ring(int unsigned base, int unsigned size);
    check_ring = 1'b1;
    ring_base = base;
    ring_size = size;
  endfunction

  function record_t read_record(int unsigned addr);
    record_t words;
    for (int beat = 0; beat < 4; beat++) begin
      int unsigned key = (addr >> 4) + beat;
      logic [127:0] data = mem.exists(key) ? mem[key] : 'x;
      for (int w = 0; w < 4; w++) words[4*beat+w] = data[32*w+:32];
    end
    return words;
  endfunction

  task automatic run();
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = 4'd0;
    vif.bresp = 2'd0;
    fork
      aw_channel();
      w_channel();
      b_channel();
    join_none
  endtask

  // ==========================================================================
  // Channels
  // ==========================================================================

  local task automatic aw_channel();
    forever begin
      @(negedge vif.clk_i);
      vif.awready = rng.chance(aw_ready_percent) && !aw_hold;
      #(SettlePs);
      if (vif.rst_ni && vif.awvalid && vif.awready) begin
        int unsigned addr = vif.awaddr;
        if (check_ring && (addr < ring_base || addr >= ring_base + 64 * ring_size))
          bng_log::error($sformatf("AXI burst at %08h outside the ring %08h + %0d slots", addr,
                                   ring_base, ring_size));
        aw_addr.push_back(addr);
        bursts++;
      end
    end
  endtask

  local task automatic w_channel();
    int beat = 0;
    forever begin
      @(negedge vif.clk_i);
      vif.wready = rng.chance(w_ready_percent) && !w_hold;
      #(SettlePs);
      if (!vif.rst_ni) beat = 0;
      else if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        beat++;
        if (w_stall_beat > 0 && beat == w_stall_beat && !vif.wlast) begin
          w_hold = 1'b1;
          w_stall_beat = 0;
        end
        if (vif.wlast) begin
          if (beat != 4) bng_log::error($sformatf("AXI burst of %0d beats", beat));
          w_bursts++;
          beat = 0;
        end
      end
    end
  endtask

  local task automatic b_channel();
    forever begin
      @(negedge vif.clk_i);
      commit();
      if (!b_active && b_queue.size() > 0 && vif.cycle >= b_queue[0].due) begin
        vif.bvalid = 1'b1;
        vif.bresp = b_queue[0].resp;
        b_active = 1'b1;
      end else if (!b_active) begin
        vif.bvalid = 1'b0;
        vif.bresp = 2'(rng.next32());
      end
      #(SettlePs);
      if (b_active && vif.rst_ni && vif.bready) begin
        response_time[b_queue[0].addr] = $realtime;
        void'(b_queue.pop_front());
        b_active = 1'b0;
        responses++;
      end
    end
  endtask

  // Data is stored even when the response is an error, so the record can
  // still be compared.
  local function void commit();
    while (aw_addr.size() > 0 && w_bursts > 0) begin
      bng_bresp_t response;
      int unsigned addr = aw_addr.pop_front();
      for (int beat = 0; beat < 4; beat++) mem[(addr>>4)+beat] = w_data.pop_front();
      w_bursts--;
      response.addr = addr;
      response.resp = inject.exists(committed) ? inject[committed] : 2'd0;
      if (response.resp != 2'd0) errors_sent++;
      response.due = vif.cycle + longint'(rng.range(0, b_delay_max));
      b_queue.push_back(response);
      committed++;
    end
  endfunction

endclass

// ============================================================================
// bng_apb_host.svh : APB4 host with PSLVERR checks
// ============================================================================

class bng_apb_host;

  virtual bng_apb_if vif;
  bng_rng            rng;
  semaphore          lock;

  // Time of the access phase that completed last, sampled like the response
  realtime           done_time;

  function new(virtual bng_apb_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    lock = new(1);
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'(rng.next32());
    vif.paddr = 12'(rng.next32());
    vif.pwdata = rng.next32();
    vif.pstrb = 4'hF;
    vif.pprot = 3'd0;
  endfunction

  // One transfer, setup phase on the next falling edge
  task automatic access(bit write, int unsigned addr, int unsigned wdata, output int unsigned rdata,
                        output bit error);
    lock.get();
    @(negedge vif.clk_i);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = 12'(addr);
    vif.pwdata = write ? wdata : rng.next32();
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'd0;

    @(negedge vif.clk_i);
    vif.penable = 1'b1;
    forever begin
      #(SettlePs);
      if (vif.pready === 1'b1) break;
      @(negedge vif.clk_i);
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    done_time = $realtime;

    @(negedge vif.clk_i);
    idle();
    lock.put();
  endtask

  task automatic write(int unsigned addr, int unsigned data, bit expect_error = 1'b0);
    int unsigned unused;
    bit error;
    access(1'b1, addr, data, unused, error);
    if (error !== expect_error)
      bng_log::error($sformatf("APB write %03h <= %08h: PSLVERR %0d, expected %0d", addr, data, error,
                               expect_error));
  endtask

  task automatic read(int unsigned addr, output int unsigned data, input bit expect_error = 1'b0);
    bit error;
    access(1'b0, addr, 0, data, error);
    if (error !== expect_error)
      bng_log::error($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic expect_read(int unsigned addr, int unsigned value, int unsigned mask = '1);
    int unsigned data;
    read(addr, data);
    if ((data & mask) != (value & mask))
      bng_log::error($sformatf("APB read %03h: %08h, expected %08h under mask %08h", addr, data, value,
                               mask));
  endtask

endclass

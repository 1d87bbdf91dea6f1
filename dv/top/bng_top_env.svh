// ============================================================================
// bng_top_env.svh : bus-functional models wired to one block
// ============================================================================

typedef class bng_scan_firmware;

class bng_top_env;

  virtual bng_reset_if  rif;
  virtual bng_stream_if svif;
  virtual bng_apb_if    pvif;
  virtual bng_axi_if    avif;

  bng_rng               rng;
  bng_stream_source     source;
  bng_apb_host          apb;
  bng_axi_memory        memory;
  bng_firmware          fw;
  bng_scan_firmware     sfw;
  realtime              period;

  function new(virtual bng_reset_if rif, virtual bng_stream_if svif, virtual bng_apb_if pvif,
               virtual bng_axi_if avif, longint unsigned seed);
    this.rif = rif;
    this.svif = svif;
    this.pvif = pvif;
    this.avif = avif;
    rng = new(seed);
    source = new(svif, seed + 1);
    apb = new(pvif, seed + 2);
    memory = new(avif, seed + 3);
    fw = new(pvif, apb, memory);
    sfw = new(pvif, apb, memory);
  endfunction

  // ==========================================================================
  // Summary
  // ==========================================================================

  // The scan build's occasions are scored by the scan firmware, those of
  // the ue build by the ue firmware
  bit                   scan_scored;

  function int open_count();
    return scan_scored ? sfw.expected.size() : fw.expected.size();
  endfunction

  function int closed_count();
    return scan_scored ? sfw.closed.size() : fw.closed.size();
  endfunction

  function int record_count();
    return scan_scored ? sfw.records : fw.records;
  endfunction

  task automatic start();
    apb.idle();
    fork
      source.run();
      fw.run();
    join_none
    memory.run();
    @(negedge pvif.clk_i);
    period = $realtime;
    @(negedge pvif.clk_i);
    period = $realtime - period;
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge pvif.clk_i);
  endtask

  // Reset of the block, with its interconnect unless the AXI master has
  // been halted and is idle, asserted after a rising edge so that no
  // handshake is judged across it
  task automatic reset(int length = 4, bit with_interconnect = 1'b1);
    @(posedge pvif.clk_i);
    #1;
    rif.request = 1'b1;
    if (with_interconnect) memory.reset();
    fw.forget();
    repeat (length) @(posedge pvif.clk_i);
    #1;
    rif.request = 1'b0;
  endtask

  // Reset with the interconnect, applied 1 ps after the edge that starts
  // cycle applied and held for length edges. Gives the cycle at whose
  // ending edge rst_ni rises.
  task automatic reset_at(longint unsigned applied, int length, output longint unsigned released);
    @(negedge pvif.clk_i);
    if (pvif.cycle >= applied)
      bng_log::error($sformatf("reset wanted in cycle %0d, which has passed (cycle %0d)", applied, pvif.cycle));
    while (pvif.cycle + 1 < applied) @(negedge pvif.clk_i);
    @(posedge pvif.clk_i);
    #1;
    rif.request = 1'b1;
    memory.reset();
    fw.forget();
    sfw.forget();
    repeat (length) @(posedge pvif.clk_i);
    #1;
    rif.request = 1'b0;
    released = pvif.cycle;
  endtask

  task automatic wait_reset_done();
    while (rif.request || !rif.rst_n) @(negedge pvif.clk_i);
    cycles(3);
  endtask

  // ==========================================================================
  // Fills
  // ==========================================================================

  function bng_fill fill(int buffer, bng_image image, fill_mode_e mode = FILL_NORMAL,
                         int cut_beats = 0);
    bng_fill request = new(buffer, image.llr);
    request.mode = mode;
    request.cut_beats = cut_beats;
    request.gap_percent = rng.range(0, 30);
    source.send(request);
    return request;
  endfunction

  task automatic wait_fill(bng_fill request, int timeout, string what);
    longint unsigned limit = svif.cycle + longint'(timeout);
    while (!request.done) begin
      if (svif.cycle > limit) begin
        bng_log::error($sformatf("%s: fill into buffer %0d not finished after %0d cycles, %0d beats taken",
                                 what, request.buffer, timeout, request.beats_accepted));
        return;
      end
      @(negedge svif.clk_i);
    end
  endtask

  task automatic fill_wait(int buffer, bng_image image, output bng_fill request);
    request = fill(buffer, image);
    wait_fill(request, 20 * image.llr.size() / 8 + 2000, "fill");
  endtask

endclass

// ============================================================================
// bng_scan_firmware.svh : scan-build firmware and record scoreboard
// ============================================================================

class bng_scan_firmware;

  virtual bng_apb_if vif;
  bng_apb_host       apb;
  bng_axi_memory     memory;

  int unsigned       ring_base;
  int unsigned       ring_size;
  int unsigned       ring_rd;

  bng_scan_expect    expected[$];
  bng_scan_expect    closed[$];
  int                occasion;
  int                cores = 1;

  bit                serve;
  bit                in_service;
  int                done_irqs;
  int                records;
  int                detections;
  int                decodes;
  int                early;
  int                skipped;

  // Occasion watchdog. A scan occasion runs up to 96 decodes at N = 512,
  // twice the 48 of the 13,000-cycle latency target, and the limit is four
  // times that, as in the ue firmware. Rate recovery of 96 jobs at
  // E = 2,048 (272 cycles each) stays inside the margin.
  int                occasion_limit = 104000;
  int                waited;
  int                longest_wait;
  bng_scan_expect    timed;

  function new(virtual bng_apb_if vif, bng_apb_host apb, bng_axi_memory memory);
    this.vif = vif;
    this.apb = apb;
    this.memory = memory;
  endfunction

  function void forget();
    expected.delete();
    occasion = 0;
    ring_rd = 0;
    records = 0;
    detections = 0;
    decodes = 0;
    early = 0;
    skipped = 0;
  endfunction

  task automatic identify(bit scan_build);
    int unsigned build;
    apb.expect_read(BNG_REG_ID, BNG_ID_VALUE);
    apb.read(BNG_REG_BUILD, build);
    cores = (build & BNG_BUILD_CORES_MASK) >> BNG_BUILD_CORES_SHIFT;
    if ((build & BNG_BUILD_SCAN_MASK) != (scan_build ? BNG_BUILD_SCAN : BNG_BUILD_UE) ||
        (cores != 1 && cores != 2) ||
        (build & BNG_BUILD_VERSION_MASK) >> BNG_BUILD_VERSION_SHIFT != BNG_VERSION)
      bng_log::error($sformatf("BUILD reads %08h in the %s build", build, scan_build ? "scan" : "ue"));
  endtask

  task automatic setup_ring(int unsigned base, int unsigned size, int unsigned level,
                            int unsigned irq_enable = BNG_IRQ_ALL);
    ring_base = base;
    ring_size = size;
    ring_rd = 0;
    apb.write(BNG_REG_RING_BASE, base);
    apb.write(BNG_REG_RING_SIZE, size);
    apb.write(BNG_REG_RING_RD, 0);
    apb.write(BNG_REG_RING_WATERMARK, level);
    apb.write(BNG_REG_IRQ_ENABLE, irq_enable);
    memory.set_ring(base, size);
  endtask

  // ==========================================================================
  // GO
  // ==========================================================================

  task automatic go(bng_scan_cfg cfg, int buffer, bng_image image, int fill_len, bit reuse = 1'b0,
                    output bng_scan_expect occ);
    cfg.write_to(apb);
    go_only(cfg, buffer, image, fill_len, reuse, occ);
  endtask

  task automatic go_only(bng_scan_cfg cfg, int buffer, bng_image image, int fill_len, bit reuse,
                         output bng_scan_expect occ);
    int unsigned number;
    occ = new(occasion + 1, buffer, cfg, image, fill_len, reuse ? BNG_END_REUSED : 0);
    occ.predict();
    expected.push_back(occ);
    apb.write(BNG_REG_GO, (buffer & BNG_GO_BUFFER_MASK) | (reuse ? BNG_GO_REUSE : 0));
    occ.go_cycle = vif.cycle;
    bng_log::note($sformatf("GO %0d on buffer %0d, reuse %0d, start %04h, threshold %0d: %0d positions, %0d jobs, %0d decodes, %0d detections predicted",
                            occ.occasion, buffer, reuse, cfg.start, cfg.threshold, occ.positions.size(),
                            occ.jobs, occ.predicted_decodes(), occ.predicted_detections()));
    occasion = (occasion + 1) % 65536;
    apb.read(BNG_REG_OCCASION, number);
    if (number != occasion) bng_log::error($sformatf("OCCASION reads %0d after GO %0d", number, occasion));
  endtask

  // ==========================================================================
  // Interrupts and ring
  // ==========================================================================

  task automatic run();
    forever begin
      @(negedge vif.clk_i);
      if (serve && vif.rst_ni && vif.irq === 1'b1) service();
    end
  endtask

  // The oldest open occasion must write its end record within
  // occasion_limit cycles of becoming the oldest. Cycles in reset or with
  // interrupt service off are not counted. Returns once an occasion
  // overruns, so the caller can end the test.
  task automatic watch();
    forever begin
      @(negedge vif.clk_i);
      if (expected.size() == 0) begin
        timed = null;
        waited = 0;
      end else begin
        if (timed != expected[0]) begin
          timed = expected[0];
          waited = 0;
        end
        if (serve && vif.rst_ni) waited++;
        if (waited > longest_wait) longest_wait = waited;
        if (waited > occasion_limit) begin
          bng_log::error($sformatf("scan occasion %0d: no end record %0d cycles after it became the oldest open",
                                   timed.occasion, occasion_limit));
          return;
        end
      end
    end
  endtask

  // A service in progress finishes its register accesses first
  task automatic stop_service();
    serve = 1'b0;
    while (in_service) @(negedge vif.clk_i);
  endtask

  task automatic service();
    int unsigned pending;
    in_service = 1'b1;
    apb.read(BNG_REG_IRQ_STATUS, pending);
    if ((pending & BNG_IRQ_W1C) != 0) apb.write(BNG_REG_IRQ_STATUS, pending & BNG_IRQ_W1C);
    if ((pending & BNG_IRQ_OCC_DONE) != 0) done_irqs++;
    if ((pending & (BNG_IRQ_OCC_DONE | BNG_IRQ_WATERMARK)) != 0) drain();
    in_service = 1'b0;
  endtask

  task automatic drain();
    int unsigned wr;
    int taken = 0;
    apb.read(BNG_REG_RING_WR, wr);
    while ((ring_rd & BNG_RING_PTR_MASK) != (wr & BNG_RING_PTR_MASK)) begin
      int unsigned index = ring_rd & BNG_RING_IDX_MASK;
      check_record(memory.read_record(ring_base + BNG_RECORD_BYTES * index));
      ring_rd = next(ring_rd);
      taken++;
    end
    if (taken > 0) begin
      apb.write(BNG_REG_RING_RD, ring_rd);

      // irq_o follows a RING_RD write only in the third cycle after its
      // access phase, so the service waits one cycle more before it returns
      // and does not take the interrupt of the records it has just read
      @(negedge vif.clk_i);
    end
  endtask

  function int unsigned next(int unsigned pointer);
    int unsigned index = (pointer & BNG_RING_IDX_MASK) + 1;
    int unsigned wrap = pointer & BNG_RING_WRAP;
    if (index >= ring_size) begin
      index = 0;
      wrap ^= BNG_RING_WRAP;
    end
    return wrap | index;
  endfunction

  function void check_record(record_t record);
    int kind = record[BNG_REC_W_HEADER] & BNG_REC_TYPE_MASK;
    int number = (record[BNG_REC_W_HEADER] & BNG_REC_OCCASION_MASK) >> BNG_REC_OCCASION_SHIFT;
    bng_scan_expect head;

    records++;
    if ($isunknown(record)) begin
      bng_log::error($sformatf("ring slot read before it was written:%s", bng_expect::dump(record)));
      return;
    end
    if (expected.size() == 0) begin
      bng_log::error($sformatf("record with no occasion outstanding:%s", bng_expect::dump(record)));
      return;
    end
    head = expected[0];
    if (number != head.occasion) begin
      bng_log::error($sformatf("record of occasion %0d while occasion %0d is open:%s", number,
                               head.occasion, bng_expect::dump(record)));
      return;
    end

    case (kind)
      BNG_REC_TYPE_SCAN_DET: begin
        detections++;
        head.check_detection(record, cores);
      end
      BNG_REC_TYPE_END: begin
        decodes += (record[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK) >> BNG_END_DECODES_SHIFT;
        early += (record[BNG_END_W_COUNTS] & BNG_END_EARLY_MASK) >> BNG_END_EARLY_SHIFT;
        skipped += int'(record[BNG_END_W_SCAN_SKIPPED]);
        head.check_end(record);
        closed.push_back(head);
        void'(expected.pop_front());
      end
      default: bng_log::error($sformatf("record of type %02h in the scan build:%s", kind, bng_expect::dump(record)));
    endcase
  endfunction

  task automatic wait_closed(int timeout, string what = "scan occasions");
    longint unsigned limit = vif.cycle + longint'(timeout);
    while (expected.size() > 0) begin
      if (vif.cycle > limit) begin
        bng_log::error($sformatf("%s: occasion %0d not closed after %0d cycles", what,
                                 expected[0].occasion, timeout));
        return;
      end
      @(negedge vif.clk_i);
    end
  endtask

endclass

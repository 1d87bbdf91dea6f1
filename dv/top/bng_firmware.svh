// ============================================================================
// bng_firmware.svh : interrupt-driven firmware and record scoreboard
// ============================================================================

class bng_firmware;

  virtual bng_apb_if vif;
  bng_apb_host       apb;
  bng_axi_memory     memory;

  // Ring as programmed
  int unsigned       ring_base;
  int unsigned       ring_size;
  int unsigned       watermark;
  int unsigned       ring_rd;

  // Occasions in GO order, and those already closed by their end record
  bng_expect         expected[$];
  bng_expect         closed[$];
  int                occasion;
  int                cores = 1;

  // Interrupt service
  bit                serve = 1'b1;
  bit                in_service;
  int                drain_limit;
  int                irq_count;
  int                done_irqs;
  int                watermark_irqs;
  int                error_irqs;
  int                overflow_irqs;
  int                dropped_irqs;
  int                records;
  int                detections;
  int                decodes;
  int                early;
  longint unsigned   irq_cycle;

  // Occasion watchdog
  int                occasion_limit = 52000;
  int                waited;
  int                longest_wait;
  bng_expect         timed;

  function new(virtual bng_apb_if vif, bng_apb_host apb, bng_axi_memory memory);
    this.vif = vif;
    this.apb = apb;
    this.memory = memory;
  endfunction

  // Forget every occasion, as a reset of the block does
  function void forget();
    expected.delete();
    occasion = 0;
    ring_rd = 0;
    records = 0;
    detections = 0;
    decodes = 0;
    early = 0;
  endfunction

  task automatic identify();
    int unsigned build;
    apb.expect_read(BNG_REG_ID, BNG_ID_VALUE);
    apb.read(BNG_REG_BUILD, build);
    cores = (build & BNG_BUILD_CORES_MASK) >> BNG_BUILD_CORES_SHIFT;
    if ((build & BNG_BUILD_SCAN_MASK) != BNG_BUILD_UE || cores != BNG_NUM_CORES_MAX ||
        (build & BNG_BUILD_VERSION_MASK) >> BNG_BUILD_VERSION_SHIFT != BNG_VERSION)
      bng_log::error($sformatf("BUILD reads %08h", build));
  endtask

  task automatic setup_ring(int unsigned base, int unsigned size, int unsigned level,
                            int unsigned irq_enable = BNG_IRQ_ALL);
    ring_base = base;
    ring_size = size;
    watermark = level;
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

  // Programs the live set and writes GO. image and fill_len are the buffer
  // contents the occasion is expected to search.
  task automatic go(bng_occ_cfg cfg, int buffer, bng_image image, int fill_len, bit reuse = 1'b0,
                    output bng_expect occ);
    cfg.write_to(apb);
    go_only(cfg, buffer, image, fill_len, reuse, occ);
  endtask

  task automatic go_only(bng_occ_cfg cfg, int buffer, bng_image image, int fill_len, bit reuse,
                         output bng_expect occ);
    int unsigned number;
    occ = new(occasion + 1, buffer, cfg, image, fill_len, reuse ? BNG_END_REUSED : 0);
    occ.predict();
    expected.push_back(occ);
    apb.write(BNG_REG_GO, (buffer & BNG_GO_BUFFER_MASK) | (reuse ? BNG_GO_REUSE : 0));
    occ.go_cycle = vif.cycle;
    occ.go_time = apb.done_time;
    bng_log::note($sformatf("GO %0d on buffer %0d, reuse %0d: %0d jobs, %0d decodes, %0d detections predicted",
                            occ.occasion, buffer, reuse, occ.jobs, occ.predicted_decodes(),
                            occ.predicted_detections()));
    occasion = (occasion + 1) % 65536;
    apb.read(BNG_REG_OCCASION, number);
    if (number != occasion) bng_log::error($sformatf("OCCASION reads %0d after GO %0d", number, occasion));
  endtask

  // ==========================================================================
  // Status
  // ==========================================================================

  task automatic status(output int unsigned value);
    apb.read(BNG_REG_STATUS, value);
    if ((value & BNG_STATUS_FILLING0) != 0 && (value & (BNG_STATUS_OWNED0 | BNG_STATUS_VALID0)) != 0)
      bng_log::error($sformatf("STATUS %08h: buffer 0 filling while owned or valid", value));
    if ((value & BNG_STATUS_FILLING1) != 0 && (value & (BNG_STATUS_OWNED1 | BNG_STATUS_VALID1)) != 0)
      bng_log::error($sformatf("STATUS %08h: buffer 1 filling while owned or valid", value));
    if ((value & BNG_STATUS_HALTED) != 0 && (value & BNG_STATUS_AXI_IDLE) == 0)
      bng_log::error($sformatf("STATUS %08h: HALTED without AXI_IDLE", value));
  endtask

  task automatic wait_status(int unsigned mask, int unsigned value, int timeout, string what);
    int unsigned seen;
    longint unsigned limit = vif.cycle + longint'(timeout);
    forever begin
      status(seen);
      if ((seen & mask) == value) return;
      if (vif.cycle > limit) begin
        bng_log::error($sformatf("%s: STATUS %08h after %0d cycles", what, seen, timeout));
        return;
      end
    end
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
  // occasion_limit cycles of becoming the oldest, four times the occasion
  // latency target. Cycles in reset or with interrupt service off are not
  // counted, because the test holds the block there on purpose. Returns once
  // an occasion overruns, so the caller can end a hung test early.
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
          bng_log::error($sformatf("occasion %0d: no end record %0d cycles after it became the oldest open",
                                   timed.occasion, occasion_limit));
          return;
        end
      end
    end
  endtask

  // A service in progress finishes its register accesses, so a reset of
  // the block must wait for it
  task automatic stop_service();
    serve = 1'b0;
    while (in_service) @(negedge vif.clk_i);
  endtask

  task automatic service();
    int unsigned pending;
    in_service = 1'b1;
    irq_count++;
    irq_cycle = vif.cycle;
    apb.read(BNG_REG_IRQ_STATUS, pending);
    if ((pending & BNG_IRQ_OCC_DONE) != 0) done_irqs++;
    if ((pending & BNG_IRQ_WATERMARK) != 0) watermark_irqs++;
    if ((pending & BNG_IRQ_ERROR) != 0) error_irqs++;
    if ((pending & BNG_IRQ_OVERFLOW) != 0) overflow_irqs++;
    if ((pending & BNG_IRQ_DROPPED) != 0) dropped_irqs++;
    if ((pending & BNG_IRQ_W1C) != 0) apb.write(BNG_REG_IRQ_STATUS, pending & BNG_IRQ_W1C);
    if ((pending & BNG_IRQ_OCC_DONE) != 0) drain(0);
    else if ((pending & BNG_IRQ_WATERMARK) != 0) drain(drain_limit);
    in_service = 1'b0;
  endtask

  // Occasion done drains the ring, because the end record may be the only
  // unread one and then holds no watermark interrupt. A watermark interrupt
  // takes at most limit records (0 for all).
  task automatic drain(int limit);
    int unsigned wr;
    int taken = 0;
    apb.read(BNG_REG_RING_WR, wr);
    while ((ring_rd & BNG_RING_PTR_MASK) != (wr & BNG_RING_PTR_MASK)) begin
      int unsigned addr = ring_base + BNG_RECORD_BYTES * (ring_rd & BNG_RING_IDX_MASK);
      check_record(memory.read_record(addr), addr);
      ring_rd = next(ring_rd);
      taken++;
      if (limit > 0 && taken >= limit) break;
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

  function void check_record(record_t record, int unsigned addr);
    int kind = record[BNG_REC_W_HEADER] & BNG_REC_TYPE_MASK;
    int number = (record[BNG_REC_W_HEADER] & BNG_REC_OCCASION_MASK) >> BNG_REC_OCCASION_SHIFT;
    bng_expect head;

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
      BNG_REC_TYPE_UE_DET: begin
        detections++;
        head.check_detection(record, cores);
      end
      BNG_REC_TYPE_END: begin
        head.end_addr = addr;
        decodes += (record[BNG_END_W_COUNTS] & BNG_END_DECODES_MASK) >> BNG_END_DECODES_SHIFT;
        early += (record[BNG_END_W_COUNTS] & BNG_END_EARLY_MASK) >> BNG_END_EARLY_SHIFT;
        head.end_cycle = vif.cycle;
        head.check_end(record);
        closed.push_back(head);
        void'(expected.pop_front());
      end
      default: bng_log::error($sformatf("record of type %02h:%s", kind, bng_expect::dump(record)));
    endcase
  endfunction

  task automatic wait_closed(int timeout, string what = "occasions");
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

  // Counters against the records read since they were last cleared
  task automatic check_counters();
    apb.expect_read(BNG_REG_CNT_DECODES, decodes);
    apb.expect_read(BNG_REG_CNT_EARLY, early);
    apb.expect_read(BNG_REG_CNT_DETECTIONS, detections);
  endtask

endclass

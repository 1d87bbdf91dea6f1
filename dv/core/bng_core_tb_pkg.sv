// ============================================================================
// bng_core_tb_pkg.sv : decode jobs and model expectations for tb_core
// ============================================================================

package bng_core_tb_pkg;

  import bng_pkg::*;
  import bng_dpi_pkg::*;
  import bng_tb_pkg::*;

  // ==========================================================================
  // RNTI table kinds
  // ==========================================================================

  typedef enum int {
    RntiOne,        // transmitted RNTI in one valid slot, others random
    RntiRandom,     // random valid bits, transmitted RNTI present or not
    RntiNone,       // no valid slot, transmitted RNTI held in an invalid one
    RntiDuplicate,  // transmitted RNTI valid in two slots
    RntiLast,       // transmitted RNTI only in slot 3, copies in invalid slots
    RntiFour,       // four distinct valid RNTIs, transmitted RNTI in slot 0
    RntiGiven       // the valid RNTIs of given_table in its order, others invalid
  } rnti_kind_e;

  // Outcome a case must show whatever the model says
  typedef enum int {
    ExpectAny,
    ExpectDetect,
    ExpectNone,
    ExpectEarly
  } expect_e;

  // ==========================================================================
  // Frame counts of the statistics runs
  // ==========================================================================

  typedef struct packed {
    int frames;
    int block_errors;
    int false_detections;
    int detections;
    int early_ends;
  } frame_counts_t;

  // ==========================================================================
  // One decode job
  // ==========================================================================

  // Members are read and written by tb_core, which Verilator does not count
  // as use, and a result is compared on its meaningful fields only.
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  class core_case;

    static int unsigned next_id = 0;

    // Transmitted RNTI of every new case when not negative
    static int forced_rnti = -1;

    // Table of the RntiGiven kind, one to NUM_RNTI entries
    static int given_table[$];

    int unsigned id;
    string group;
    int a;
    int e;
    int seed;
    real snr_db;
    int flags;
    rnti_kind_e rnti_kind;
    expect_e outcome;
    int rnti_tx;
    int expect_slot;  // lowest valid slot holding rnti_tx, or -1
    bit sent_payload[$];  // payload of a job read from a vector file

    rnti_table_t rntis;
    core_job_t descriptor;

    chandle job;
    chandle dec;
    int n_log2;
    int n;
    int k;
    int mode;
    int rounds;
    int walk_rounds;

    // Progress in the testbench
    int rounds_seen;
    int extra_rounds;
    bit load_done_seen;
    bit offered;
    longint load_done_cycle;
    longint offer_cycle;

    // verilator lint_off VARHIDDEN
    function new(string group, int a, int e, int seed, real snr_db, int flags,
                 rnti_kind_e rnti_kind, expect_e outcome);
      this.id        = next_id++;
      this.group     = group;
      this.a         = a;
      this.e         = e;
      this.seed      = seed;
      this.snr_db    = snr_db;
      this.flags     = flags;
      this.rnti_kind = rnti_kind;
      this.outcome   = outcome;
    endfunction
    // verilator lint_on VARHIDDEN

    function string describe();
      return $sformatf(
          "job %0d (%s: seed=%0d A=%0d E=%0d N=%0d K=%0d mode=%0d snr=%.2f dB flags=%0d RNTIs valid=%b %04h %04h %04h %04h tx=%04h)",
          id,
          group,
          seed,
          a,
          e,
          n,
          k,
          mode,
          snr_db,
          flags,
          rntis.valid,
          rntis.value[0],
          rntis.value[1],
          rntis.value[2],
          rntis.value[3],
          rnti_tx
      );
    endfunction

    // Model outcome, for the short case of a failure
    function string expected_text();
      if (bng_dpi_dec_detected(dec) == 0) begin
        return $sformatf("no detection, early=%0d, %0d rounds", bng_dpi_dec_early(dec), rounds);
      end
      return $sformatf(
          "detection rnti=%04h slot=%0d margin=%0d, %0d rounds",
          bng_dpi_dec_rnti(
              dec
          ),
          bng_dpi_dec_rnti_slot(
              dec
          ),
          bng_dpi_dec_margin(
              dec
          ),
          rounds
      );
    endfunction

    // ------------------------------------------------------------------------
    // Job and model decode
    // ------------------------------------------------------------------------

    // Returns 0 when the model refuses the job
    function bit create(bng_rng rng);
      draw_rntis(rng);
      job = bng_dpi_job_new(a, e, rnti_tx, seed, snr_db, flags);
      if (job == null) return 0;
      finish(rng);
      return 1;
    endfunction

    // Job from stored LLRs read elsewhere, with its transmitted payload
    function bit create_stored(bng_rng rng, int store[$], bit payload[$]);
      draw_rntis(rng);
      job = bng_dpi_job_empty(a, e);
      if (job == null) return 0;
      foreach (store[i]) bng_dpi_job_set_store_llr(job, i, store[i]);
      bng_dpi_job_recover(job);
      sent_payload = payload;
      finish(rng);
      return 1;
    endfunction

    function void finish(bng_rng rng);
      n_log2 = bng_dpi_job_n_log2(job);
      n      = 1 << n_log2;
      k      = bng_dpi_job_k(job);
      mode   = bng_dpi_job_mode(job);

      build_descriptor(rng);
      dec = bng_dpi_decode(
          job,
          int'(rntis.valid),
          int'(rntis.value[0]),
          int'(rntis.value[1]),
          int'(rntis.value[2]),
          int'(rntis.value[3]),
          0
      );
      rounds = bng_dpi_dec_rounds(dec);
      walk_rounds = bng_dpi_dec_walk_rounds(dec);
    endfunction

    function void dispose();
      if (dec != null) bng_dpi_dec_free(dec);
      if (job != null) bng_dpi_job_free(job);
      dec = null;
      job = null;
    endfunction

    // ------------------------------------------------------------------------
    // RNTI table
    // ------------------------------------------------------------------------

    function int other_rnti(bng_rng rng);
      int value;
      do value = rng.range(0, 65535); while (value == rnti_tx);
      return value;
    endfunction

    function void draw_rntis(bng_rng rng);
      int slot;
      int twin;
      rnti_tx = (forced_rnti >= 0) ? forced_rnti : rng.range(1, 65535);
      for (int r = 0; r < NUM_RNTI; r++) rntis.value[r] = RNTI_W'(other_rnti(rng));
      rntis.valid = '0;
      expect_slot = -1;

      case (rnti_kind)
        RntiOne: begin
          slot = rng.range(0, NUM_RNTI - 1);
          rntis.value[slot] = RNTI_W'(rnti_tx);
          for (int r = 0; r < NUM_RNTI; r++) rntis.valid[r] = (r == slot) || rng.chance(50);
        end
        RntiRandom: begin
          rntis.valid = NUM_RNTI'(rng.range(0, (1 << NUM_RNTI) - 1));
          if (rng.chance(80)) rntis.value[rng.range(0, NUM_RNTI-1)] = RNTI_W'(rnti_tx);
        end
        RntiNone: begin
          rntis.value[rng.range(0, NUM_RNTI-1)] = RNTI_W'(rnti_tx);
        end
        RntiDuplicate: begin
          slot = rng.range(0, NUM_RNTI - 2);
          twin = rng.range(slot + 1, NUM_RNTI - 1);
          rntis.value[slot] = RNTI_W'(rnti_tx);
          rntis.value[twin] = RNTI_W'(rnti_tx);
          rntis.valid = '1;
        end
        RntiLast: begin
          for (int r = 0; r < NUM_RNTI; r++) rntis.value[r] = RNTI_W'(rnti_tx);
          rntis.valid = NUM_RNTI'(1 << (NUM_RNTI - 1));
        end
        RntiFour: begin
          rntis.value[0] = RNTI_W'(rnti_tx);
          for (int r = 1; r < NUM_RNTI; r++) begin
            bit clash;
            do begin
              clash = 1'b0;
              for (int q = 0; q < r; q++) clash |= rntis.value[r] == rntis.value[q];
              if (clash) rntis.value[r] = RNTI_W'(other_rnti(rng));
            end while (clash);
          end
          rntis.valid = '1;
        end
        RntiGiven: begin
          if (given_table.size() == 0 || given_table.size() > NUM_RNTI) begin
            $fatal(1, "core_case: given RNTI table of %0d entries", given_table.size());
          end
          foreach (given_table[r]) begin
            rntis.value[r] = RNTI_W'(given_table[r]);
            rntis.valid[r] = 1'b1;
          end
        end
        default: $fatal(1, "core_case: unknown RNTI kind %0d", rnti_kind);
      endcase

      for (int r = NUM_RNTI - 1; r >= 0; r--) begin
        if (rntis.valid[r] && int'(rntis.value[r]) == rnti_tx) expect_slot = r;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Descriptor sent with load_start
    // ------------------------------------------------------------------------

    // Fields the core only carries are random, so the result check sees
    // whether every bit of the descriptor came through.
    function void build_descriptor(bng_rng rng);
      job_t d;
      d.occasion             = OCC_W'(rng.next32());
      d.cand                 = CAND_W'(rng.next32());
      d.merged               = {16'(rng.next32()), 32'(rng.next32())};
      d.al_log2              = AL_LOG2_W'(rng.range(0, NUM_AL - 1));
      d.first_cce            = CCE_W'(rng.next32());
      d.size_idx             = SIZE_IDX_W'(rng.next32());
      d.a                    = A_W'(a);
      d.e                    = E_W'(e);
      d.llr_start            = STORE_LLR_IDX_W'(rng.next32());
      d.buffer               = rng.next32() % 2 == 1;
      d.core                 = '0;
      d.rntis                = rntis;
      d.threshold            = (MARGIN_W - 1)'(rng.next32());

      descriptor.job         = d;
      descriptor.code.n_log2 = LOG_N_W'(n_log2);
      descriptor.code.k      = K_W'(k);
      descriptor.code.mode   = rm_mode_e'(mode);
    endfunction

    // ------------------------------------------------------------------------
    // Channel words and frozen mask
    // ------------------------------------------------------------------------

    function chan_word_t chan_word(int word);
      chan_word_t value;
      for (int j = 0; j < CHAN_LLRS; j++) begin
        value[j] = LLR_W'(bng_dpi_job_chan_llr(job, CHAN_LLRS * word + j));
      end
      return value;
    endfunction

    // Bits at and above N carry no meaning and are driven at random
    function logic [N_MAX-1:0] frozen_mask(bng_rng rng);
      logic [N_MAX-1:0] mask;
      for (int i = 0; i < N_MAX; i++) begin
        mask[i] = (i < n) ? (bng_dpi_job_frozen(job, i) != 0) : rng.chance(50);
      end
      return mask;
    endfunction

    // ------------------------------------------------------------------------
    // Result against the model
    // ------------------------------------------------------------------------

    // Returns an empty string on a match, otherwise the first difference.
    // Slot, RNTI, margin and payload carry meaning only on a detection.
    function string compare(core_result_t seen);
      int detected = bng_dpi_dec_detected(dec);
      int early = bng_dpi_dec_early(dec);

      if (seen.job !== descriptor.job) begin
        return $sformatf("job descriptor expected %h seen %h", descriptor.job, seen.job);
      end
      if (int'(seen.detected) != detected) begin
        return $sformatf("detected expected %0d seen %0d", detected, seen.detected);
      end
      if (int'(seen.early) != early) begin
        return $sformatf("early expected %0d seen %0d", early, seen.early);
      end
      if (detected == 0) return "";

      if (int'(seen.rnti_slot) != bng_dpi_dec_rnti_slot(dec)) begin
        return $sformatf("rnti_slot expected %0d seen %0d", bng_dpi_dec_rnti_slot(dec),
                         seen.rnti_slot);
      end
      if (int'(seen.rnti) != bng_dpi_dec_rnti(dec)) begin
        return $sformatf("rnti expected %04h seen %04h", bng_dpi_dec_rnti(dec), seen.rnti);
      end
      if (int'(seen.margin) != bng_dpi_dec_margin(dec)) begin
        return
            $sformatf("margin expected %0d seen %0d", bng_dpi_dec_margin(dec), int'(seen.margin));
      end
      for (int i = 0; i < a; i++) begin
        if (int'(seen.payload[i]) != bng_dpi_dec_payload_bit(dec, i)) begin
          return $sformatf(
              "payload bit %0d expected %0d seen %0d",
              i,
              bng_dpi_dec_payload_bit(
                  dec, i
              ),
              seen.payload[i]
          );
        end
      end
      return "";
    endfunction

    // Outcome rules of the case itself, checked on the RTL result
    function string check_expectation(core_result_t seen);
      case (outcome)
        ExpectDetect: begin
          if (!seen.detected) return "no detection where the transmitted RNTI is valid";
          if (int'(seen.rnti) != rnti_tx) begin
            return $sformatf("rnti %04h detected, %04h transmitted", seen.rnti, rnti_tx);
          end
          if (int'(seen.rnti_slot) != expect_slot) begin
            return $sformatf(
                "rnti_slot %0d, lowest valid slot holding the RNTI is %0d",
                seen.rnti_slot,
                expect_slot
            );
          end
          for (int i = 0; i < a; i++) begin
            if (int'(seen.payload[i]) != bng_dpi_job_payload_bit(job, i)) begin
              return $sformatf("payload bit %0d differs from the transmitted bit", i);
            end
          end
        end
        ExpectNone: begin
          if (seen.detected) return "detection reported where none is possible";
        end
        ExpectEarly: begin
          if (!seen.early) return "early termination expected on noise-only input";
          if (bng_dpi_dec_early(dec) == 0) return "model does not terminate early on this case";
          if (seen.detected) return "detection reported on an early-terminated decode";
        end
        default: ;
      endcase
      return "";
    endfunction

    // Block error against the transmitted frame, as the model counts it
    function bit block_error(core_result_t seen);
      if ((flags & JobNoiseOnly) != 0) return 1;
      if (!seen.detected || int'(seen.rnti) != rnti_tx) return 1;
      for (int i = 0; i < a; i++) begin
        int sent = (sent_payload.size() > 0) ? int'(sent_payload[i]) : bng_dpi_job_payload_bit(
            job, i
        );
        if (int'(seen.payload[i]) != sent) return 1;
      end
      return 0;
    endfunction

    function void count(core_result_t seen, inout frame_counts_t counts);
      bit error = block_error(seen);
      counts.frames++;
      counts.block_errors += int'(error);
      counts.false_detections += int'(seen.detected && error);
      counts.detections += int'(seen.detected);
      counts.early_ends += int'(seen.early);
    endfunction

  endclass
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

  // ==========================================================================
  // Code parameters of the specification
  // ==========================================================================

  // Used only to confirm that a directed corner case sits where intended
  function automatic int spec_n_log2(int a, int e);
    int k = a + CRC_LEN;
    int c = $clog2(e);
    int n1 = c;
    int n2 = $clog2(8 * k);
    int n;
    if (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e) n1 = c - 1;
    n = (n1 < n2) ? n1 : n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic int spec_mode(int a, int e);
    int k = a + CRC_LEN;
    if (e >= (1 << spec_n_log2(a, e))) return ModeRepetition;
    if (16 * k <= 7 * e) return ModePuncturing;
    return ModeShortening;
  endfunction

  // Rough Es/N0 of the BLER waterfall, from an Eb/N0 near 2 dB at rate A/E
  function automatic real waterfall_snr(int a, int e);
    return 2.0 + 10.0 * $log10(2.0 * real'(a) / real'(e));
  endfunction

endpackage

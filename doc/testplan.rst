.. ============================================================================
.. testplan.rst : tests of the block and the cases still to be written
.. ============================================================================

=========================
Bingen-SCL Test Plan
=========================

1. Approach
===========

Expected values come from the C reference model over DPI, never from the
design. The model and the tests are written from the specification. Every test
is self-checking, runs on a fixed seed from a random initial state with
assertions on, and applies back-pressure on every interface it drives. The
core is tested alone because it is the hardest unit, rate recovery and the
selection network have their own benches, and everything else is tested at the
top level.

2. Tests in make test
=====================

The table below lists the test targets run by make test.

======================  ===========================================================
Target                  Content
======================  ===========================================================
test-tables             package tables against py3gpp, CRC tables regenerated
test-model-tables       model tables against the RTL packages
test-chain              C encoding chain bit for bit against py3gpp, every A, E on
                        each side of every N and mode boundary
test-noiseless          noiseless detection at every A, fixed and double model
test-scl                model against an independent Python decoder, every round
test-peer               double model against py3gpp's SC decoder on a sample
test-far-model          20,000 noise-only decodes at A = 140 and A = 40
test-bler-short         fixed and double model agree on a short accuracy run
test-dpi                the DPI library loads and decodes in Verilator
test-core               core bit exact against the fixed-point model, nine tests
                        listed in section 3
test-list-sort          selection network against a reference selection, ties,
                        flagged paths competing
test-crc-lag            bng_crc alone under fast-leaf traffic against a reference
                        of the CRC rules, checks lagging behind their leaves,
                        resets in mid-decode, and all_flagged_o low after each
                        reset and decode start until the reference flags every
                        path
test-ratrec             ingress and rate recovery against the model, ingress
                        error cases, reset with the source sending
test-ratrec-cycles      every job within E/8 + 16 cycles
test-top                top-level tests on the two-core ue build, listed in
                        section 3, and the random occasion test on three more
                        fixed seeds
======================  ===========================================================

2.1 Register, Counter and Scan Tests
------------------------------------

The tests below are part of test-top. The register and counter tests run in
both builds. With VARIANT=scan, test-top runs the scan tests and the register
and counter tests in place of the ue occasion tests. Scan expectations come
from the scan occasion model (``model/bng_occ_scan.c``), which enumerates the
positions and calls the fixed-point decoder in its scan build. Each occasion
also checks the model's position order against an enumeration written in the
testbench from the rule of the interface document.

==================  ===========================================================
Test                Content
==================  ===========================================================
reg_header          register header against the interface document (offsets,
                    fields, reset values, limits, record fields), every
                    register read after reset, read-back of every RW field
                    with random reserved bits
reg_errors          PSLVERR and unchanged register for unmapped and misaligned
                    addresses, writes to RO registers, out-of-range values
                    (reserved bits not checked), registers of the other build,
                    RING_RD at or above RING_SIZE or outside RING_RD to
                    RING_WR (with records left in the ring), and a read of GO
                    returning 0
counters            CNT_DECODES, CNT_EARLY, CNT_SKIPPED and CNT_DETECTIONS
                    against the model after full, cancelled and (scan) limited
                    occasions, CNT_DROPPED and CNT_ABANDONED after unmarked
                    beats and cut fills, clearing by any write
counter_clear       every counter against a read and a clearing write in the
                    cycle of its increment. A dropped beat (CNT_DROPPED) and a
                    first beat that discards an unfinished fill
                    (CNT_ABANDONED) are placed at each cycle from 8 before to
                    4 after the access phase. CNT_DECODES, CNT_DETECTIONS,
                    CNT_EARLY and CNT_SKIPPED are updated when the DMA takes a
                    result or an end record, which no port shows, so one
                    occasion (a detection, an early decode, or a detection
                    with a cancelled GO queued behind it) is replayed with
                    the access at each cycle around the update
irq_clear           IRQ_STATUS.DROPPED, OVERFLOW, OCC_DONE and ERROR against a
                    read and a write of 1 placed at each cycle from 8 before
                    to 4 after the dropped beat, the beat past 16,384 LLRs and
                    the end record's write response (with SLVERR), and irq_o
                    against the bits after each trial
ring_race           four-slot ring full with one end record waiting. RING_RD
                    is moved by one, and a second access is placed at each
                    cycle around the waiting record's write response: a read
                    of RING_WR, a RING_RD write (both take effect), a RING_RD
                    write to the new RING_WR (accepted exactly when a read
                    would see RING_WR moved) and a write of 1 to every
                    IRQ_STATUS bit (WATERMARK follows the unread count).
                    RING_FULL and WATERMARK are checked against the pointers
                    after each trial
ctrl_race           DISCARD1 against the TLAST of a fill, HALT against the
                    start of a replayed occasion's first burst, and ABORT
                    against the TLAST that lets a pending GO start (placed
                    from a sweep of STATUS reads that finds where PENDING
                    falls), each at every cycle around the event. ABORT swept
                    over the last job hand-off of a replayed three-job
                    occasion, which no port shows: ABORTED must change once,
                    and every end record must fit its skipped jobs and
                    decode count
scan_rnti           codewords of random RNTIs at random positions, sizes,
                    masks, CCE_LLRS and CORESETs, recovered RNTIs and records
scan_threshold      one codeword of margin m searched with SCAN_THRESHOLD at m,
                    m + 1, m - 1, 0 and 32,767
scan_limit          135-CCE CORESET of 259 positions: SCAN_LIMIT, skipped
                    count and first position not searched, reuse GOs from that
                    position until every position was searched exactly once,
                    codewords on both sides of each cut, a start past the last
                    position
scan_noise          noise-only CORESET at threshold 0, where the unflagged
                    decodes of negative margin must not be reported, and at the
                    largest margin the model finds (1 if every margin is
                    negative)
scan_new_occasion   GO on the other buffer in mid-scan, and a waiting GO
                    cancelled by a reuse GO that abandons again, with each
                    abandoned end record checked against the prefix of
                    positions it searched
scan_reset          reset after HALT and AXI_IDLE, and reset with the memory
                    in mid-scan, reset values, then an exact occasion
scan_reset_first    APB read and stream beat in the first cycle after reset
==================  ===========================================================

Counter saturation at 2^32 - 1 is not reached in simulation, because the
fastest increment (one dropped beat a cycle) needs 2^32 cycles.

Each sweep of counter_clear, irq_clear and ring_race checks one rule against
the read timing of the interface document (section 2). A read returns the
value at the end of its setup phase and a write keeps an update of its own
cycle, so exactly one event offset, the update in the setup cycle, is seen by
neither the read nor the write. Every earlier event is seen by the read only
and every later one is kept by the write only. A write that won over an update
of its own cycle would leave two such offsets. The rule holds whatever the
delay from the port to the register, which the tests report and do not check.
The replayed occasions of counter_clear rely on the block taking the same
cycles for the same occasion from an idle state, which each trial checks on
its last write response.

CTRL.DISCARDn in the cycle a scan occasion ends with SCAN_LIMIT and its hold
begins is not tested. The start of the hold shows at no port, and a replayed
occasion of 96 decodes per trial is too slow for a sweep in test-top.

3. Top-Level Tests
==================

Every top-level test runs on bng_top with NumCores = 2, with random gaps in
the stream, random back-pressure on the AXI port and an interrupt-driven
firmware model that drains the ring. The firmware model checks every record against the occasion
model, which enumerates, merges and validates the jobs of the shadowed set and
decodes each one with the fixed-point model.

The cycle at which a decode ends is not predicted, so detection records are
compared as a set within their occasion. The dispatch rule is checked instead.
Core 0 takes jobs from the front of the order and core 1 from the back, so the
detections of core 0 must arrive in increasing order of the job's first
(candidate, size) pair and those of core 1 in decreasing order of its last
pair. At the end record the order is split into the jobs reached by core 0
from the front, the jobs reached by core 1 from the back and, in an abandoned
occasion, the jobs between them that neither reached. Some such split must
give exactly the skipped and invalid masks, the decode and early-termination
counts, SHORT_FILL and the detections seen, each detection on a core that can
have run it. An occasion that ran to completion must also match the model's
end record word for word. An abandoned occasion, whose stopping point depends
on timing, is held to the split alone, and its ABANDONED or ABORTED flag must
be set exactly when its skipped mask is not zero.

The table below lists the tests. Each runs alone as make test-top-<name>.

==================  ===============================================================
Test                Content
==================  ===============================================================
single              one detection among candidates at four ALs
multi               detections at several ALs, sizes and RNTIs, noisy codewords
none                noise only, no detection
rnti_slots          each RNTI slot, an invalid slot, no valid RNTI
dup_rnti            duplicate RNTI values, lowest slot reported
merge_share         merged candidates and CCEs shared between ALs
invalid             candidates outside the CORESET and with E < K
saturated           all-saturated stream LLRs
payload_sizes       A = 12, 13, 139 and 140
big_e               E above 2N at AL 16
rm_boundary         both sides of the puncturing and shortening choice
random              random occasions, at SEED and at seeds 1, 2 and 3
stale_fill          GO before the first beat of its fill, and GO with REUSE
abandon_idle        abandonment while rate recovery is idle
all_invalid         an occasion with no valid job, then a fill of its buffer
abort_first         ABORT before the first job, and ABORT of a pending GO
rego_fill           reuse GO of the running buffer followed by a fill
new_mid_search      new occasion in mid-search
go_go_go            GO, GO, GO with decodes in flight
small_ring          ring smaller than an occasion, drained on the watermark
ring_full           ring full with firmware not reading
axi_error           SLVERR and DECERR responses
reset_fill          reset with the source in mid-fill
reset_halt          reset after HALT and AXI_IDLE with records waiting
reset_decode        reset after HALT and AXI_IDLE with decodes running
reset_first         an access on each interface in the first cycle after reset
short_fill          candidate past a short fill, SHORT_FILL
fill_stall          fill of a valid, unsearched buffer, DISCARD
reuse_rr_fill       reuse GO while an abandoned job reads the buffer
go_full             four cancelled end records waiting, GO refused
cut_fill            first beat inside an unfinished fill
overflow            fill longer than 16,384 LLRs
no_marker           beats without the first-beat marker
registers           refused accesses, reserved bits, counters
two_cores           detections from both cores, across ALs and within one AL
merge_levels        merged candidates at every AL, met by core 1 from the back
new_both_busy       new occasion while both cores decode, then GO, GO while both
                    decode it, with end records in GO order
ring_both           ring full with both cores stalled, then drained
reset_both          reset with the interconnect in mid-burst, both cores busy,
                    APB read and fill from the first cycle after it
reset_both_halt     reset alone after HALT with both cores busy and the source in
                    mid-fill, APB read from the first cycle after it
latency             occasion latency, four occasions of 48 N = 512 decodes
==================  ===============================================================

The latency test measures the cycles from the completion of the GO write to
the write response of the end record and prints MET or MISS against the
required 13,000 cycles. A miss is reported and does not fail the test, but a
wrong record does, and so does an occasion whose figure cannot be measured.
Its occasions are the following:

* Noise at A = 140, 48 AL 4 candidates at E = 512, so decodes may end early.
* Codewords at A = 140, and then at A = 100, that are correct except for the
  CRC bit decided last, found from the input-bit interleaver for K and the
  information set. No path is flagged before the last leaf, so early
  termination cannot shorten any decode. The model confirms this for every
  job, by decoding the same codewords without the inverted bit and finding
  them detected after the same number of selection rounds. A CORESET of 128
  CCEs holds only 32 AL 4 candidates at E = 512, so SIZE0 and SIZE1 both hold
  A and 16 candidates are decoded under both, which gives separate decodes.
* 32 AL 16 decodes at E = 2,048 and 16 AL 4 decodes at E = 512, all failing
  at the last leaf, which shows whether rate recovery at 8 LLRs per cycle
  keeps both cores fed.

4. Core Tests
=============

test-core runs tb_core once per test below, each on CORE_SEED. Every decode is
compared with the fixed-point model over DPI: the survivors, parents, choices
and metrics of every selection round at the trace ports, then the verdict,
early flag, RNTI and slot, margin, payload and the descriptor carried through.
A failure prints the case (seed, A, E, N, K, RNTI table), the model's outcome,
the first differing round and what the core gave.

=========  ===================================================================
Test       Content
=========  ===================================================================
random     40 decodes of random A, E, Es/N0 near the waterfall and RNTI table
corners    E on each side of the repetition, puncturing and shortening
           boundaries and of both N rules, E above 2N, A = 12, 40, 100 and
           140, each noiseless, noisy and all-saturated, and RNTI tables with
           no valid entry, duplicates and only slot 3
noiseless  one noiseless decode at every A from 12 to 140
early      noise-only decodes at A = 140 over nine E, each ending early
leaves     the largest leaf of each kind: REP of 256 (the largest that any
           code has), RATE1 and SPC of 32, three codes each, confirmed by the
           model's labels, noiseless, noisy and saturated
dr4        CRC bits inside RATE1 and SPC leaves at A = 40 and inside REP,
           RATE1 and SPC leaves at A = 140, on seeds where u and x differ in a
           CRC bit on the best path (no A = 40 code has a CRC bit in a REP
           leaf)
lag        decodes the model ends early (noise only, no valid RNTI, low
           Es/N0, wrong RNTI) with the next load ready at once, so a lagging
           check's rounds meet the next decode's first round
b2b        back-to-back jobs of different A and N with results held back, so
           a result waits, a decode holds its final choice and a buffer is
           loaded
reset      resets while loading, decoding and offering a result, and a load
           in the first cycle after reset
=========  ===================================================================

After the model's last round of a decode that the model ended early, the core
may show up to CRC_LAG_ROUNDS more rounds while the CRC check lags. Each must
equal the round of the model's walk carried on as if no slot were flagged. A
round after the last round of a decode that did not end early fails. A
decode's first round has exactly two survivors and every later round at least
four, which tells the lagging rounds of one decode from the first round of the
next. The lag in cycles (CRC_LAG_MAX) is not visible at the core's ports and is
not checked here.

N = 32 never occurs, because K is at least 36, so the core tests cover N = 64
to 512.

make core-cycles prints, at N = 512 for A = 40, 100 and 140 and for
noise-only decodes at A = 140 that the model ends before their last leaf, the
cycles of one decode alone and start to
start over eight back-to-back decodes, beside the model's step and round
counts. It fails on a mismatch with the model and prints MISS when A = 140
takes more than the 500-cycle budget.

5. Planned Cases
================

The cases below wait for parts that are not built yet. Each rule is already in
the specification.

==========================================  ====================================
Case                                        Waits for
==========================================  ====================================
two cores completing in the same cycle,     a check inside the block, because
core 0's record first                       the ports cannot show that two
                                            decodes ended in one cycle
counter saturation at 2^32 - 1              a property in bng_regs, because no
                                            test reaches it from the ports
cover points and 90% line and branch        coverage run, once every unit runs
coverage                                    at the top level
formal proofs of ordering and ownership     formal run
==========================================  ====================================

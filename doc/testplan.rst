.. ============================================================================
.. testplan.rst : tests, coverage, proofs and mutants of the block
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
core is tested alone because it is the hardest unit. Rate recovery with
ingress, the selection network, bng_list, bng_crc and the scan scheduler have
benches of their own, and everything else is tested at the top level.

2. Tests in make test
=====================

The table below lists the test targets run by make test. With VARIANT=scan,
make test runs test-top alone, because the other targets do not depend on the
build.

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
test-dpi                the DPI library loads, decodes and counts in Verilator
test-core               core bit exact against the fixed-point model, and the
                        testbench's frame counts against the model's, ten tests
                        listed in section 4
test-crc-scan           scan-build core (tb_crc_scan) against the model's residue
                        RNTI, margin and threshold on 150 noiseless, noisy and
                        noise-only decodes, the smallest and largest A first
test-crc-lag            bng_crc alone (tb_crc_lag) under fast-leaf traffic against
                        a reference of the CRC rules, checks lagging behind their
                        leaves, resets in mid-decode, and all_flagged_o low after
                        each reset and decode start until the reference flags
                        every path
test-crc-clamp          bng_crc final choice (tb_crc_clamp) with metrics set to put
                        the margin at and beyond +32,767 and -32,768, and random
                        metrics and flags, against the rule of the algorithm
                        document (section 11)
test-list-sort          two benches. tb_list_sort checks the selection network
                        against a reference selection, with ties and with flagged
                        parents competing. tb_list checks the rounds of bng_list
                        against a behavioural list model
test-ratrec             ingress and rate recovery (tb_ratrec) against the model in
                        four runs: ingress (drops, abandonment, overflow, stalls,
                        DISCARD and TKEEP), corners (both sides of every mode
                        boundary, odd E, every start alignment, E = 4N), random,
                        and reset (in the middle of fills and loads, with the
                        source still sending)
test-ratrec-cycles      the cycles run of tb_ratrec, back-to-back identical codes,
                        every job within E/8 + 16 cycles and a waiting job taken
                        at its set-up hand-off
test-sched-scan         scan scheduler (tb_sched_scan) against a reference
                        enumeration in five parts: random (60 occasions), continue
                        (a 135-CCE CORESET searched by reuse GOs until every
                        position was searched once), cancel, stop (first position
                        not issued, skipped and invalid positions) and hold (a
                        buffer held after SCAN_LIMIT until a reuse GO, DISCARD or
                        a GO without reuse)
test-top                top-level tests on the two-core build, listed in sections
                        2.1 and 3, and the random occasion test (scan_rnti in the
                        scan build) on twelve more fixed seeds (1 to 6, 8 to 11,
                        17 and 21)
======================  ===========================================================

2.1 Register, Counter and Scan Tests
------------------------------------

The tests below are part of test-top. The register and counter tests run in
both builds. With VARIANT=scan, test-top runs the scan tests and the register
and counter tests in place of the ue occasion tests. Scan expectations come
from the scan occasion model (``model/bng_occ_scan.c``), which enumerates the
positions and calls the fixed-point decoder in its scan build. Each occasion
also checks the model's position order against an enumeration written in the
testbench from the rule of the interface document. The scan firmware model
fails a test when the oldest open occasion writes no end record within
104,000 cycles, four times the 26,000 cycles that 96 decodes at N = 512 take
at the rate of the occasion latency target.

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
                    CNT_EARLY and CNT_SKIPPED are updated one cycle after the
                    DMA takes a result or an end record, which no port shows,
                    so one occasion (a detection, an early decode, or a
                    detection with a cancelled GO queued behind it) is
                    replayed with the access at each cycle around the update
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
                    would see RING_WR moved), a write of 1 to every
                    IRQ_STATUS bit (WATERMARK follows the unread count) and a
                    read of IRQ_STATUS, which must see the response one cycle
                    later than a read of RING_WR does. irq_o must fall in the
                    third cycle after the RING_RD write and rise in the third
                    cycle after the response. RING_FULL and WATERMARK are
                    checked against the pointers after each trial. Then
                    RING_WATERMARK is written four times and RING_RD once,
                    each flipping the level, with IRQ_STATUS read in the
                    directly following transfer (level from before the
                    write), in the transfer after (new level), and irq_o
                    changing in the third cycle after the write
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
                    masks, CCE_LLRS and CORESETs, recovered RNTIs and records.
                    A round whose drawn configuration leaves no position where
                    a codeword fits is drawn again, up to 20 times, and the
                    test stops with an error if none fits. A round that ends
                    with SCAN_LIMIT must leave STATUS.OWNEDn set, and it is
                    continued by reuse GOs from the first position not
                    searched until the order ends, after which OWNEDn must be
                    clear. Seeds 1 and 2 reach this case on buffer 1, and
                    seeds 17 and 21 on buffer 0, which a later round fills
                    again. It runs at SEED and at the twelve fixed seeds of
                    the random test (section 2)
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
scan_reset_held     an occasion of 100 AL 1 positions ends with SCAN_LIMIT and
                    holds buffer 0, with the next fill's first beat waiting.
                    Reset is applied with the hold in place and at each cycle
                    from 3 before to 2 after where STATUS.BUSY reads clear
                    (found by back-to-back STATUS reads), on to the cycle after
                    the end record's address phase. The first beat must be
                    taken no earlier than the fourth rising edge after rst_ni
                    rises, the fill must complete, and STATUS, FILL_LEN0,
                    OCCASION, the counters and SCAN_START must read as after a
                    reset. A last occasion runs against the model, and
                    DISCARD0 ends its hold
scan_both_finish    8-CCE CORESET at AL 4 with 128 LLRs per CCE and two sizes,
                    searched from AL 4 CCE 0 size 1, so that core 0 decodes
                    that position at SIZE1 and core 1 decodes AL 4 CCE 4 at
                    SIZE0, each a detection. SIZE1 and SIZE0 of 140 and 95, 139
                    and 94, and 120 and 61 end both decodes in the same cycle,
                    which the testbench finds from the core result valids
                    inside bng_top. The ring must then hold core 0's record
                    first, and the test fails unless at least one occasion
                    reaches that case. +BOTH_SWEEP=<SIZE1> runs SIZE0 from 12
                    to 140 and logs the cycle of each result
halt_pressure       CTRL.HALT written while records wait behind AWREADY held
                    low, WREADY held low, both, or a burst stalled after one
                    to three beats, two trials of each with random timing.
                    Once HALTED shows, every burst is whole, at most four
                    started or ended after the access phase, and
                    CNT_DETECTIONS is at most four above the detection
                    records in the ring. With every channel ready for 1,500
                    to 3,000 cycles no burst starts, and CNT_DETECTIONS
                    rises until the queue of four records is full. In the
                    second round HALT is then cleared, and the queued
                    records, the rest of the occasion and a cancelled GO's
                    end record must be written in order and match the model,
                    with CNT_DETECTIONS equal to the detection records in the
                    ring and no burst after HALT is set again. The block is
                    then reset alone with a GO waiting (and in the first
                    round records queued), which it must forget, a fill and a
                    CTRL read start in the first cycle after it, and an
                    occasion runs against the model
go_race             GO against the TLAST of its buffer's fill at offsets from
                    -3 to 3 cycles, each occasion exact against the model
                    with the fill's length, and CTRL.ABORT followed by a GO
                    back to back and one cycle apart while an occasion runs
                    and another GO waits. The running occasion must end with
                    ABORTED and the waiting GO with CANCELLED, and the new
                    GO waits for its fill and runs in full. Every live
                    register is rewritten behind a GO that waits for its
                    fill, which must search with the values from before.
                    OCCASION and STATUS.PENDING are read in the transfer
                    directly after a GO (setup phase in the cycle after the
                    access phase), where they must hold the values from
                    before the GO, and in the transfer after that, where they
                    must hold the new ones. Last, GOs follow each other at
                    the smallest APB spacing behind a running occasion until
                    one is refused, which must be the sixth, the first that
                    would need a fifth cancelled end record
ctrl_read           STATUS read in the transfer directly after a CTRL write
                    and in the transfer after that, for an ABORT that cancels
                    a waiting GO (PENDING) and for HALT set and cleared with
                    the AXI master idle (HALTED). After ABORT the first read
                    must return the value from before the write and the
                    second the new one. HALTED must show the write in both
                    reads, because HALT is held in the register block
reset_apb           an APB transfer with its setup phase at each cycle from
                    three before the reset is applied to five after it ends,
                    as a write of SIZE1, a read of RING_BASE and a write of an
                    out-of-range CCE_LLRS. A transfer that completed before
                    the reset must be undone by it. Every later one, the one
                    in its access phase when the reset is applied and the one
                    whose setup phase is the first cycle after it included,
                    must complete at the fourth rising edge after rst_ni
                    rises (or at once if its access phase comes later) with
                    its usual effect, read data and PSLVERR
ring_resize         RING_SIZE written from 64 to 2 slots at each cycle around
                    the records of the replayed one-decode occasion of
                    ring_race. An accepted write must find no burst in flight
                    and send every later record to the new ring from slot 0,
                    with RING_WR wrapping at 2, and a refused write changes
                    nothing. Both outcomes must occur
discard_fill        DISCARD1 with the first beat of a 20-beat fill into buffer
                    1 taken at each cycle from 3 before to 4 after its access
                    phase, and once 10 before. The discard must change
                    nothing: VALID1, FILL_DONE1, FILL_LEN1 of the whole fill,
                    no dropped or abandoned beat, and an occasion on the fill
                    exact against the model, every other fill holding a
                    codeword
go_handoff          a reuse GO swept over the job hand-offs of the replayed
                    three-job occasion of ctrl_race. ABANDONED must be set on
                    the replaced occasion exactly when a job is left unissued,
                    every end record must fit its skipped jobs and decode
                    count, the new occasion must match the model, and a window
                    found by bisection must give both outcomes
                    (GoStartAtHandoff counts the GO acting in the cycle of a
                    hand-off)
reg_access          refused reads (unmapped, misaligned and the other build's
                    registers) returning 0, HALT following bit 1 of every CTRL
                    write that carries ABORT or DISCARD, an ABORT with no
                    occasion open changing nothing before a GO that must take
                    the next occasion number, and repeated reads of a counter
                    leaving it unchanged
fill_status         STATUS and FILL_LEN during a fill (FILLING set, FILL_DONE
                    clear, the LLRs accepted so far), after TLAST and after a
                    DISCARD (valid flag cleared, FILL_DONE and FILL_LEN kept),
                    a TLAST beat with TKEEP 0x00 and 0x05 counted by its set
                    bits, OVERFLOW set again by a second beat past 16,384 LLRs
                    after a clear, and a first beat held by the valid flag of
                    buffer 1 offered from 4 cycles before to 3 after a DISCARD1
                    access phase, which must be taken in the second cycle after
                    it or when offered if later
go_discard          GO without REUSE for valid buffer 1, with no job to run,
                    and DISCARD1 in a later transfer at the smallest spacing
                    and one and two cycles later, which must leave the occasion
                    started on the fill, and the two writes in the other order,
                    which must leave the GO pending until a new fill
discard_owned       DISCARD1 from 2 to 40 cycles after the GO of a short
                    occasion on buffer 1, with the first beat of the next fill
                    into buffer 1 offered in the same cycle. The occasion and
                    the next one on the waiting fill must match the model
                    exactly, the fill must end valid with its whole length, and
                    at least one discard must act while the buffer is owned
                    (its first beat taken after the cycle the discard acts)
abort_discard       ABORT with DISCARDn in one CTRL write. With no occasion
                    open the ABORT changes nothing, the next GO takes the next
                    occasion number, and VALID0 reads set in the transfer
                    directly after the write and clear in the one after. With
                    an occasion of 16 AL 2 jobs on the other buffer, which
                    must end with ABORTED, buffer 1 is idle (STATUS unchanged,
                    a later fill taken as offered), valid (VALID1 read as
                    above, and a first beat held by it taken in the second
                    cycle after the access phase) or filling for a waiting GO,
                    with its first beat 12 cycles before the access phase or
                    in the cycle the write acts (the GO is cancelled and the
                    fill ends valid with its whole length). Last, buffer 1 is
                    owned by the occasion that the ABORT stops, with the first
                    beat of the next fill waiting, which must be taken no
                    earlier than the second cycle after the access phase and
                    end valid. In the scan build buffer 1 is also held after
                    SCAN_LIMIT, where the ABORT leaves the hold and the discard
                    ends it (OWNED1 read set, then clear). Each fill that the
                    discard met is then searched exactly against the model
counter_saturate    each counter in turn written 1 below 2^32 - 1 (2 below for
                    CNT_SKIPPED, which one end record raises by more) with the
                    others cleared, then a full occasion, a cancelled GO behind
                    a reuse occasion, 37 unmarked beats and two cut fills. The
                    written counter must read 2^32 - 1, every other counter
                    exactly its events from the model, and a clearing write
                    must leave 0. The testbench writes the counter's register
                    (value_q in bng_regs) through a hierarchical reference,
                    which is the only internal register it writes
==================  ===========================================================

Counter saturation at 2^32 - 1 is not reached from the ports in
simulation, because the fastest increment (one dropped beat a cycle) needs
2^32 cycles. counter_saturate therefore starts each counter just below the
limit. Verilator 5.052 gives every instance of a generate loop the sampled
history of the first instance in a property with ``|=>`` or ``$past`` on a signal
declared inside the loop, which made the assertion Saturates of bng_regs
follow CNT_DECODES in every counter. Saturates and NeverWraps therefore
compare with a register of the previous value, within one cycle, and hold in
counter_saturate for every counter. No other assertion in rtl/ or dv/ has a
``|=>`` or ``$past`` on a signal declared inside a generate loop (found by a search
for both and a reading of each hit). The preset write makes Verilator report value_q as
written by two processes (MULTIDRIVEN, a warning).

Each sweep of counter_clear, irq_clear and ring_race checks one rule against
the read timing of Bingen-SCL Interface (section 2). A read returns the
value at the end of its setup phase and a write keeps an update of its own
cycle, so exactly one event offset, the update in the setup cycle, is seen by
neither the read nor the write. Every earlier event is seen by the read only
and every later one is kept by the write only. A write that won over an update
of its own cycle would leave two such offsets. The rule holds whatever the
delay from the port to the register, which the tests report and do not check.
The replayed occasions of counter_clear rely on the block taking the same
cycles for the same occasion from an idle state, which each trial checks on
its last write response.

CTRL.DISCARDn against the end of a scan occasion with SCAN_LIMIT is tested in
test-sched-scan, which places the discard in the cycle of the 96th offer and
in the cycle of the end from the scheduler's own signals. A sweep in test-top
would need a replayed occasion of 96 decodes per trial, which is too slow.
The HALT sweep of ctrl_race counts AWVALID rises with AWREADY high.
halt_pressure covers the records that the DMA has taken before HALT and
writes later under back-pressure. No port shows a record being taken, so it
judges the queue by the counters, which the DMA adds when it takes a result.

3. Top-Level Tests
==================

Every top-level test runs on bng_top with random gaps in the stream, random
back-pressure on the AXI port and an interrupt-driven firmware model that
drains the ring. The firmware model checks every record against the occasion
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
random              random occasions, at SEED and at seeds 1 to 6, 8 to 11, 17
                    and 21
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
neg_margin          three codewords at low Es/N0 (A = 40, 140 and 12) whose chosen
                    path ends above a flagged path, found with the model on
                    fixed seeds: negative margin, RNTI and encoded payload
abort_at_start      ABORT against the TLAST that lets a pending GO start while an
                    occasion runs, TLAST swept from 8 cycles before to 8 after
                    the access phase. Before the start the GO is cancelled, the
                    running occasion is ABORTED and the buffer stays valid. From
                    the cycle the start takes effect the running occasion is
                    ABANDONED only, the new one ABORTED and the buffer consumed.
                    The outcome must change exactly once over the sweep, with
                    the first cancel at a TLAST in the ABORT access cycle
first_beat_start    reuse GO against the first beat of a fill into the same
                    buffer, the beat swept from 6 cycles before to 6 after the
                    access phase. A beat taken by the deciding cycle wins and the
                    occasion searches the new fill after its TLAST. A later beat
                    waits while the old fill is searched. The records show which
                    fill was searched, and the outcome must change exactly once,
                    the last beat that wins being offered two cycles after the
                    access phase
go_at_start         a reuse GO for the running buffer against the TLAST that lets a
                    pending GO start, TLAST swept from 6 cycles before to 6 after
                    the access phase. A TLAST in the access cycle or later must
                    leave the pending GO cancelled and its buffer valid, and an
                    earlier one must leave it started and then abandoned before its
                    first job, its buffer consumed. The running occasion ends
                    ABANDONED and the reuse occasion matches the model
latency             occasion latency, five occasions of 48 N = 512 decodes
both_finish         two AL 4 candidates at E = 512 and 128 LLRs per CCE, each a
                    detection, with payloads of 140 and 95, 139 and 94, and 120
                    and 61 bits. Core 1 decodes the smaller payload and starts
                    after the first job's rate recovery, so both decodes end in
                    the same cycle. The testbench samples the two core result
                    valids inside bng_top. In an occasion where both rise in the
                    same cycle with a detection, the ring must hold core 0's
                    record first, and the test fails unless at least one
                    occasion reaches that case. +BOTH_SWEEP=<A> runs the second
                    payload from 12 to 140 behind a first payload of A and logs
                    the cycles between the two results, which is how the pairs
                    were chosen
==================  ===============================================================

The latency test measures the cycles from the completion of the GO write to
the write response of the end record and prints MET or MISS against the
required 13,000 cycles. A miss is an error and fails the test, as do a wrong
record and an occasion whose figure cannot be measured. Its occasions are the
following:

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
* 48 AL 16 candidates at E = 2,048 and A = 140 with distinct first CCEs, the
  occasion that rate recovery bounds. One codeword that fails at the last
  leaf repeats every 512 LLRs across the CORESET. Candidates 10 to 38 start at
  CCEs 0 to 112 in steps of 4 and read it whole. The others start at CCEs 2
  to 74 in steps of 4 and read it rotated. Under the two-ended dispatch
  (Bingen-SCL Interface, section 5.2) core 0 issues upwards from candidate 0
  and core 1 downwards from candidate 47, so the last jobs of the two cores
  are adjacent candidates. Both fail at the last leaf whenever core 0 issues
  at least 11 jobs and core 1 at least 10. The model confirms the late
  failure for candidates 10 to 38, as above, and finds no decode of the
  occasion detected.

The testbench also runs parts of the latency test alone: latency_late runs
the two occasions of codewords failing at the last leaf, latency_al16 the
occasion of 32 AL 16 decodes and latency_rr the occasion that rate recovery
bounds (make test-top-latency_late, make test-top-latency_al16 and make
test-top-latency_rr). They are not in make test, because latency runs them.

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
count      no decode. Each line of ``dv/tests/cases/frame_counts.txt`` is one
           decode outcome, and the lines cover every row of the frame-count
           table of Bingen-SCL Reference Model (section 6.3). Each is counted by
           core_case::count and by the model's bng_count_frame over DPI, must
           add the block error, false detection and detection written on the
           line in both, and leaves the two sets of counts equal. Seen payload
           bits at and above A differ from the sent ones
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

tb_core binds ``dv/core/bng_walk_check.sv`` into bng_sc_ctrl. Its assertion
NoNodeAfterAllFlagged fails when the walk starts a node (issues its first
chunk) in or after the cycle in which bng_crc reports every path flagged,
before the next decode start, which is the stop rule of Bingen-SCL Decoder
Core (section 3). A walk that goes on after that report gives the same
result a little later, so the ports do not show it.

Three more runs of tb_core are make targets outside make test. Each compares
every decode with the fixed-point model like the tests above.

===============  =============================================================
Target           Run
===============  =============================================================
core-cycles      at N = 512 for A = 40, 100 and 140, and for noise-only decodes
                 at A = 140 that the model ends before their last leaf, the
                 cycles of one decode alone and start to start over eight
                 back-to-back decodes, beside the model's step and round
                 counts. It fails on a mismatch with the model and prints MISS
                 when A = 140 takes more than the 500-cycle budget
core-sweep       SWEEP_FRAMES model jobs of one A, E and Es/N0, one seed each
core-vectors     the frames of a vector file from the model's encode command,
                 against the file's RNTI or VECTOR_TABLE. make bler and make
                 far run this test on each piece of an RTL point
===============  =============================================================

5. Coverage
===========

Every testbench model that make test builds is instrumented with Verilator's
``--coverage-line`` and ``--coverage-user`` and carries the cover point
checkers of ``dv/coverage/``. Each simulation run of make test writes its own
data file under ``$(BUILD)/coverage/data``, named after the build and the test
target, so make coverage needs no build or run of its own. make test clears
its build's data when it starts and lists the runs that each of its targets
must leave data for. The run lists come from make test's own test lists
(TESTS, TOP_RUNS, CORE_TESTS and RATREC_TESTS), so a test added there is
counted without a change to the coverage files.

make coverage merges the data of the last make test of the ue build and of
the scan build with verilator_coverage and reports line and branch coverage of
each unit (each module file in rtl/), the total and every cover point. The
testbench files are left out of the figures. CI runs it after both make test
runs. The target fails when any of the following holds:

* A unit is below 90% of its lines or below 90% of its branches, or a module
  file of either build's file list has no data.
* A cover point was never hit, a cover point of the code is missing from
  section 5.3, or a point of section 5.3 is found in no checker or RTL file.
* A test of either build failed, or a run left no data file or more than one.
* An exclusion has no reason, no longer matches its lines, or holds no
  coverage point.
* verilator_coverage is missing, or a line of the data file or of the
  exclusion list cannot be read.

5.1 Figures
-----------

Verilator records a count for every block of statements and for every arm of
an ``if``, ``case`` and ``?:``. A source line is covered when a block or arm
that contains it counted at least once, and a branch is an arm. Counts of
every instance of a module and of both builds are added, so a line is covered
when any instance reaches it.

Combinational blocks are counted each time they are evaluated, whether or not
their output is used in that cycle. A covered line of combinational logic
therefore shows that it was evaluated, not that a test depended on it. The
cover points of section 5.3 count the cases that matter in cycles where they
take effect.

5.2 Exclusions
--------------

Excluded code is listed in ``dv/coverage/exclusions.tsv``, one region a row
with its reason. A row is found by the text of its first and last line, so it
follows the code when lines move. The rows fall into three groups:

* Constant functions that build localparam tables. They run only at
  elaboration, so no simulation can reach them.
* Defaults and clamps that no input reaches. The defaults of the state
  registers of bng_crc and bng_sc_ctrl are never taken, because every value
  the registers can hold from reset is a listed state. The lower clamp of n in
  bng_ratrec_code never applies, because every issued job has K of at least 36
  and E of at least K, which puts n1 and n2 at 5 or more.
* Arms of a function that end in ``return`` (the leaf set and leaf kind of
  bng_sc_ctrl and the saturation of g in bng_sc_lane_fg). These arms are
  reached, but Verilator 5.052 never counts an arm that ends in ``return``,
  which was checked on a small example. The row names the tests that check
  their behaviour bit for bit.

Code that a test could reach is never excluded, even where no current test
reaches it.

5.3 Cover Points
----------------

The cover points below are concurrent cover properties in checkers bound into
the RTL from ``dv/coverage/``, so tb_core and the unit testbenches count the
points of the units they instantiate. The RTL's own ``BNG_COVER`` points are
reported with them. Each is hit when its condition held in at least one cycle
of any test.

========================  ============================================  ==================
Cover point               Condition                                     Intended test
========================  ============================================  ==================
RepeatAboveTwiceN         a job loaded with repetition and E > 2N       big_e
PunctureAtBoundary        punctured job that one more payload bit       rm_boundary
                          would shorten (16(K + 1) > 7E)
ShortenAtBoundary         shortened job that one fewer payload bit      rm_boundary
                          would puncture (16(K - 1) <= 7E)
SmallestPayloadDetected   detection at A = 12                           payload_sizes
LargestPayloadDetected    detection at A = 140                          payload_sizes
SharedCceTwoLevels        two jobs of one occasion at different ALs     merge_share
                          on overlapping CCEs
NewOccasionMidSearch      abandoned end record after at least one       new_mid_search
                          decode
SaturatedBeat             accepted full beat whose eight LLRs all       saturated
                          clip to +-31
MergedCandidates          job loaded with more than one merged          merge_share
                          candidate
InvalidCandidate          end record with an invalid candidate          invalid
CancelledGo               end record of a cancelled GO                  go_go_go
AbortedOccasion           end record of an aborted occasion             abort_first
AbortPendingGo            ABORT while a GO is pending                   abort_first
ShortFill                 end record with SHORT_FILL                    short_fill
ReuseGo                   end record of a reuse GO                      stale_fill
ScanLimit                 end record with SCAN_LIMIT                    scan_limit
GoRefused                 GO written while STATUS.GO_FULL is set        go_full
NoValidRnti               job loaded with no valid RNTI                 rnti_slots
DuplicateRnti             job loaded with two equal valid RNTIs         dup_rnti
DetectionInSlot3          detection reported in RNTI slot 3             rnti_slots
DetectionCore0            detection from core 0                         two_cores
DetectionCore1            detection from core 1                         two_cores
EarlyTermination          result of an early-terminated decode          none
DetectionNegativeMargin   ue detection with a negative margin           neg_margin
BothCoresOffer            both cores offer a result in one cycle        ring_both
BothCoresFinishTogether   both cores raise a result in the same cycle   scan tests
BothDetectCore0First      both cores offer a detection and core 0's     ring_both
                          is taken
FillOverflow              fill past 16,384 LLRs                         overflow
BeatDropped               beat dropped outside a fill                   no_marker
FillCut                   fill cut by a new first beat                  cut_fill
FirstBeatStalled          first beat held off by an owned buffer        fill_stall
RingFullCoreStalled       ring full with a core result waiting          ring_full
RingFullBothStalled       ring full with both core results waiting      ring_both
WatermarkReached          ring at or above the watermark                small_ring
SlaveError                SLVERR write response                         axi_error
DecodeError               DECERR write response                         axi_error
ApbError                  PSLVERR                                       reg_errors
GoStartAtHandoff          job handed to rate recovery in the cycle      go_handoff
                          after the access phase of a reuse GO for a
                          buffer that is not filling
HaltedIdle                HALT set with the AXI master idle             reset_halt
ResetMidFill              reset with a fill in progress                 reset_fill
ResetMidBurst             reset with AWVALID or WVALID high             reset_both
ResetMidDecode            reset with a core busy                        reset_decode
ResetBothCoresBusy        reset with both cores busy                    reset_both
LeafRate0                 rate-0 leaf                                   test-core
LeafBit                   single-bit leaf                               test-core
LeafRep                   repetition leaf                               test-core leaves
LeafRate1                 rate-1 leaf                                   test-core leaves
LeafSpc                   SPC leaf                                      test-core leaves
LastCrcBitInWideLeaf      last leaf of a decode carries more than one   test-core dr4
                          information bit, the last CRC bit among them
FlaggedPathCompetes       selection where flagged and unflagged         test-core early
                          parents both have survivors
AllPathsFlagged           every path flagged                            test-core early
RepetitionSumLargest      repetition sum of +124, the largest possible  test-core corners
RepetitionSumSmallest     repetition sum of -124                        test-core corners
ScanReported              scan result at or above SCAN_THRESHOLD        scan_rnti
ScanBelowThreshold        unflagged scan result below SCAN_THRESHOLD    scan_threshold
ScanNegativeMargin        unflagged scan result with a negative margin  scan_noise
========================  ============================================  ==================

The repetition sum never saturates, because E is at most four times N and the
store holds 6-bit LLRs, so the largest sum is four times 31.

The order of two records that meet at the DMA does not show at the ports,
because the ring holds them in the order they were queued and nothing tells
which decode ended first. The assertion CoreZeroQueuedFirst in bng_dma checks
in every simulation that no record of core 1 enters the result FIFO while core
0 offers a result, and BothDetectCore0First counts the cycles in which
the rule decides the order.

The RTL's own points are listed below.

========================  ============================================  ==================
Cover point               Condition                                     Intended test
========================  ============================================  ==================
CoverFirstBeatWins        first beat of a fill for the pending buffer   first_beat_start
                          in the cycle its start is decided
CoverGoAtStart            GO written in the cycle a decided start       go_at_start
                          takes effect
CoverAbortAtStart         ABORT in the cycle a decided start takes      abort_at_start
                          effect
CoverAbandon              ingress abandons a fill                       cut_fill
CoverOverflow             ingress fill overflow                         overflow
CoverFirstStalled         first beat held off after reset               fill_stall
CoverSeveralOpen          more than one deinterleaver word open         test-ratrec
CoverBackToBack           rate recovery read starts right after the     test-ratrec
                          last pick of the job ahead
CoverStartDuringDone      rate recovery start while a load-done flag    test-ratrec
                          is still set
RepOverChunks             repetition sum over more than one chunk       test-core
Rate1Largest              rate-1 leaf of the largest size               test-core leaves
SpcLargest                SPC leaf of the largest size                  test-core leaves
ChainTaken                chained selection round taken by the leaf     test-core
LeafAbandoned             leaf abandoned by a decode stop               test-core early
========================  ============================================  ==================

5.4 Results
-----------

The table below gives the figures of make coverage on SEED = 7 after the
exclusions of section 5.2. They come from the data that make test wrote in
both builds during one run of the CI script on a clean clone of the
repository at commit 79d2cd3, and the report passed on that data. The
exclusions remove 51 points in 14 regions. bng_core.sv and bng_sc.sv hold
only instances and continuous assignments, which Verilator does not count, so
they have no points.

==========================  =====================  =====================
File                        Lines                  Branches
==========================  =====================  =====================
bng_chanbuf.sv              41 / 41 (100.0%)       20 / 20 (100.0%)
bng_chanbuf_llr.sv          3 / 3 (100.0%)         2 / 2 (100.0%)
bng_chanbuf_setup.sv        5 / 5 (100.0%)         4 / 4 (100.0%)
bng_crc.sv                  132 / 132 (100.0%)     42 / 42 (100.0%)
bng_crc_paths.sv            106 / 106 (100.0%)     20 / 20 (100.0%)
bng_crc_queue.sv            67 / 67 (100.0%)       12 / 12 (100.0%)
bng_crc_table.sv            51 / 51 (100.0%)       12 / 12 (100.0%)
bng_dma.sv                  103 / 103 (100.0%)     26 / 26 (100.0%)
bng_dma_format.sv           40 / 40 (100.0%)       12 / 12 (100.0%)
bng_fifo.sv                 22 / 22 (100.0%)       16 / 16 (100.0%)
bng_ingress.sv              73 / 73 (100.0%)       28 / 28 (100.0%)
bng_list.sv                 89 / 89 (100.0%)       22 / 22 (100.0%)
bng_list_sort.sv            52 / 52 (100.0%)       8 / 8 (100.0%)
bng_psum.sv                 29 / 29 (100.0%)       12 / 12 (100.0%)
bng_ram_sp.sv               6 / 6 (100.0%)         4 / 4 (100.0%)
bng_ratrec.sv               128 / 128 (100.0%)     44 / 44 (100.0%)
bng_ratrec_code.sv          65 / 65 (100.0%)       24 / 24 (100.0%)
bng_ratrec_combine.sv       15 / 15 (100.0%)       2 / 2 (100.0%)
bng_ratrec_deint.sv         40 / 40 (100.0%)       10 / 10 (100.0%)
bng_ratrec_frozen.sv        53 / 53 (100.0%)       14 / 14 (100.0%)
bng_regs.sv                 212 / 212 (100.0%)     58 / 58 (100.0%)
bng_reset_sync.sv           5 / 5 (100.0%)         2 / 2 (100.0%)
bng_rntirec.sv              13 / 13 (100.0%)       2 / 2 (100.0%)
bng_sc_ctrl.sv              118 / 118 (100.0%)     38 / 38 (100.0%)
bng_sc_label.sv             22 / 22 (100.0%)       4 / 4 (100.0%)
bng_sc_lane_copy.sv         17 / 17 (100.0%)       6 / 6 (100.0%)
bng_sc_lane_fg.sv           19 / 19 (100.0%)       16 / 16 (100.0%)
bng_sc_lanes.sv             39 / 39 (100.0%)       8 / 8 (100.0%)
bng_sc_leaf.sv              197 / 197 (100.0%)     42 / 42 (100.0%)
bng_sc_order.sv             39 / 39 (100.0%)       14 / 14 (100.0%)
bng_sc_reduce.sv            38 / 38 (100.0%)       16 / 16 (100.0%)
bng_sched.sv                235 / 235 (100.0%)     48 / 48 (100.0%)
bng_sched_endq.sv           42 / 42 (100.0%)       14 / 14 (100.0%)
bng_sched_enum.sv           194 / 194 (100.0%)     48 / 48 (100.0%)
bng_sched_scan.sv           137 / 137 (100.0%)     32 / 32 (100.0%)
bng_top.sv                  13 / 13 (100.0%)       2 / 2 (100.0%)
Total                       2460 / 2460 (100.0%)   684 / 684 (100.0%)
==========================  =====================  =====================

Every line and branch is covered, and all 70 cover points are hit. The rarest
are DecodeError and CoverFirstBeatWins, hit once each, and DuplicateRnti,
DetectionInSlot3, CoverGoAtStart, ShortenAtBoundary, DetectionNegativeMargin
and CoverAbortAtStart, hit two or three times each.

5.5 Cost of Coverage
--------------------

The instrumented models run slower and compile more C++ than plain ones.
The table below compares the CPU time of the random and leaves runs of make
test-core with and without coverage (COVERAGE=0). Each pair was run side by
side on this machine while other jobs loaded it (load about 25 on 8
processors), so only the ratio is meaningful.

=========  ===========  ============  =====
Test       Plain (s)    Covered (s)   Ratio
=========  ===========  ============  =====
random     2.91         4.90          1.68
leaves     1.73         3.10          1.79
=========  ===========  ============  =====

The instrumented tb_core is generated as 342 C++ files against 190 for the
plain one. The slow-down of the top-level testbench was not measured.

The mutant copies build with coverage as well, so each copy takes every C++
file that its line leaves unchanged from the compiler cache entries of make
test's own build. M12 (make mutants MUTANT_IDS=M12) took 411 s to build and be
killed as an instrumented copy, and 615 s as a plain copy whose cache held a
plain tb_core, both run side by side under the same load. Plain copies would
also need a second, plain build of every model in CI to draw on, and the plain
tb_core alone took 32 minutes to build from an empty cache under that load, so
the copies are instrumented.

6. Formal Proofs
================

SymbiYosys proves the properties that simulation reaches least reliably:
order, nothing lost or duplicated, the L smallest of 2L candidates, exclusive
ownership of a CCE store buffer, release within a cycle, and the spacing of
the leaves against the depth of the CRC queue. The properties sit
in checker modules in ``dv/formal``, bound to the units with ``bind``, so the
RTL is not changed. Each property exists twice. With BNG_FORMAL defined it is
a clocked assertion of one expression, the only form SymbiYosys reads. Without
it, it is a concurrent assertion, and the bind files (``dv/formal/bng_fv.f``,
and ``dv/formal/bng_fv_core.f`` for the checker bound to bng_core) put every
checker into every Verilator build of tb_core, the unit benches and the
top-level testbench. A checker follows one item that it chooses freely (a
push, an occasion, a lane of a word). A proof explores every choice, and a
simulation draws one at random.

The proofs read the RTL with read_slang and BNG_NO_ASSERT, because the units'
own assertions use implication, which SymbiYosys does not read. Every proof
starts in reset, and reset is free in every later cycle, so each proof covers
a reset in mid-operation.

6.1 Proofs in make formal
-------------------------

make formal runs the proofs below, FORMAL_JOBS of them side by side (half the
processors by default), each limited to FORMAL_TIMEOUT (240 s). The lemma
tasks of list_sort have one and a half times that limit, because they are the
longest runs and take about two minutes each on a loaded machine.
ratrec_combine has twice that limit for its fault runs, and the sc_leaf and
crc_walk tasks have twice that limit, because sc_leaf/prove ran past 240 s in
a CI run beside three layouts after taking 102 s beside one. make formal prints one
line per proof with its result, engine and whether it is bounded (with its
depth) or unbounded, and a last line with the wall time. A failed, timed-out,
erroring or undecided proof fails the target. An unbounded proof holds in
every reachable state, by k-induction (smtbmc) or by an inductive invariant
(abc pdr). A bounded proof holds for the given number of cycles from reset
only.

The table below gives the result of one make formal run with FORMAL_JOBS = 4,
on a machine shared with other builds (load average 40 to 46).

====================  =====================  ============================================  =====================  =======
Proof                 Unit and size          Properties                                    Engine and result      Time
====================  =====================  ============================================  =====================  =======
fifo/d4w3             bng_fifo, depth 4,     CountExact, EmptyExact, FullExact,            abc pdr, unbounded     5 s
                      width 3                FollowedInside, FollowedLeavesInOrder
fifo/d3w2             bng_fifo, depth 3,     as above, with pointers that wrap below a     abc pdr, unbounded     3 s
                      width 2                power of two
ratrec_combine        bng_ratrec_combine,    SaturatingSum, NeverMinus128                  smtbmc bitwuzla,       52 s
                      full size                                                            unbounded
                                                                                           (k-induction, 2)
sched_endq/d4         bng_sched_endq,        HeadInOrder, LeaveInOrder, EmitIsHandshake,   smtbmc bitwuzla,       6 s
                      depth 4, 3 writers     OfferedWhenWritten, LeaveIntact               unbounded
                                                                                           (k-induction, 4)
sched_endq/d8         bng_sched_endq,        as above                                      smtbmc bitwuzla,       12 s
                      depth 8 as built,                                                    unbounded
                      3 writers                                                            (k-induction, 4)
list_sort/li          bng_list_sort,         RankCounted and RanksDistinct of candidate    smtbmc bitwuzla,       68 s
                      full size (L = 8,      i, one task for each i from 0 to 15           unbounded
                      16-bit metrics)                                                      (k-induction, 3)
list_sort/rk          bng_list_sort,         LatencyTwo and SurvivorRanked of survivor k,  smtbmc bitwuzla,       21 s
                      full size              one task for each k from 0 to 7, rank         unbounded
                                             lemmas assumed                                (k-induction, 3)
sched_enum            bng_sched_enum, two    OfferWhileIssuing, OfferIntoFreeOutput,       smtbmc bitwuzla,       10 s
                      cores, as built        ValidFromOffer, HeldUntilAccepted,            unbounded
                                             JobOfRunningOccasion, HelperPipeIssuing       (k-induction, 3)
sched_scan            bng_sched_scan, two    as sched_enum, without HelperPipeIssuing      smtbmc bitwuzla,       2 s
                      cores, as built                                                      unbounded
                                                                                           (k-induction, 3)
ownership/ue          bng_ingress and        TakenOnlyAtStart, RunKeepsOwned,              smtbmc bitwuzla,       26 s
                      bng_sched (ue, two     OfferKeepsOwned, ReadKeepsOwned,              unbounded
                      cores), enumerator     StartNotIntoFill, ReleasedNextCycle,          (k-induction, 3)
                      free                   HeldKeepsOwned, HeldStaysEmpty,
                                             StoreNotWrittenWhileOwned, FillNeverOwned,
                                             FirstBeatWaits, StartWhenIdle, IssueHeld,
                                             WriteInWindow, WriteOnce, WriteOncePerCycle
ownership/scan        as above, scan build,  as above, without IssueHeld                   smtbmc bitwuzla,       18 s
                      scan enumerator free                                                 unbounded
                                                                                           (k-induction, 3)
sc_leaf/prove         bng_sc_leaf request    ChainTakenWhenOffered, ChainOnlyInFlight,     abc pdr, unbounded     32 s
                      register, with a       OneLoadPerCycle, ReqNotOverwritten,
                      model of bng_list      NoLateRound, NoFlipStall, RanksInTime,
                      (fv_sc_leaf.sv)        SelectAnswersLeaf, NoStepWhileSelecting
sc_leaf/cover         bng_sc_leaf            Rate1LargestDone, SpcLargestDone,             smtbmc yices, cover,   22 s
                                             FirstAsAddLeaves, ChainAccepted,              depth 24
                                             FlipAbandoned
crc_walk/prove        bng_sc_ctrl and        WalkSpacing, HelperRoundSpacing,              smtbmc yices,          104 s
                      bng_sc_leaf, all code  HelperLeafRounds and 18 helpers of the        unbounded
                      sizes, with a model    harness                                       (k-induction, 6)
                      of bng_list
                      (fv_crc_walk.sv)
crc_walk/cover        as above               BitLeafAtSpacing, WideLeafAtSpacing           smtbmc yices, cover,   117 s
                                                                                           depth 24
crc_queue/contract    bng_crc_queue as       QueueNeverFull, WaitingLeafFits and five      smtbmc yices,          40 s
                      built, leaves at the   helpers                                       unbounded
                      required spacing                                                     (k-induction, 4)
                      (fv_crc_queue.sv)
crc_queue/walk        bng_crc_queue, leaves  as above, with WaitingLeaves and              smtbmc yices,          12 s
                      at the walk's spacing  WaitingLeafBits                               unbounded
                                                                                           (k-induction, 4)
crc_queue/fill        as contract            QueueFilled, SixBitLeafWaits                  smtbmc yices, cover,   11 s
                                                                                           depth 24
crc_queue/walk_fill   as walk                ThirdLeafWaits, FiveBitLeafWaits              smtbmc yices, cover,   46 s
                                                                                           depth 32
====================  =====================  ============================================  =====================  =======

sc_leaf.sby also holds a bounded task of depth 48 (sc_leaf/bmc), which make
formal does not run, because sc_leaf/prove holds without a bound. The list_sort
rows give the longest task of each group (the lemma tasks took
36 s to 68 s, the survivor tasks 12 s to 21 s). The whole run took 4 minutes
58 seconds of wall time. The crc_walk and crc_queue rows come from a later
run of those six proofs alone (make formal with FORMAL_PROOFS set to them and
FORMAL_JOBS = 2), which took 3 minutes 12 seconds of wall time on the same
machine at a load average of about 20. A second run of the six with
FORMAL_JOBS = 1 on a lighter load took 98 s, crc_walk/prove 26 s and
crc_walk/cover 35 s of it. The whole list has not been run together since
they were added. The rows of sched_enum, sched_scan and the two ownership
proofs come from another run of those four alone (make formal
FORMAL_PROOFS="sched_enum sched_scan ownership/ue ownership/scan"
FORMAL_JOBS=2, load average about 16), which took 30 s of wall time and 46 s
of processor time. The scheduler rules and their helpers added 2 s and 6 s
to the two ownership proofs against the figures of the full run, and
sched_scan is new.

The properties state the following rules.

* bng_fifo. The count equals pushes minus pops, empty and full follow it, and
  the followed push leaves with its data exactly when the entries ahead of it
  have left, so entries keep their order and none is lost or duplicated.
* bng_ratrec_combine. A plain write sets the followed lane, and each
  repetition adds to it with saturation to [-127, +127] in arrival order
  (Bingen-SCL Algorithm, section 5). The lane never holds -128.
* bng_sched_endq. End records leave with occasion numbers 1, 2, 3 and on after
  reset. The head record is offered exactly when its record has been written
  and has not left, so a cancel record written early waits for the record of
  the occasion before it. The followed record leaves with the fields that
  were written.
* bng_list_sort. Candidates are ordered by validity, then metric, then index
  (Bingen-SCL Algorithm, section 9, and Bingen-SCL Core, the selection
  network). Survivor k, two cycles after its set was accepted, is a copy of
  source index, validity and metric of the one candidate that has exactly k
  candidates ahead of it in that set (SurvivorRanked), and the output is valid
  exactly two cycles after the input (LatencyTwo). Because the order is total,
  every count below 2L belongs to exactly one candidate, so the survivors are
  the L smallest in order. The rank lemmas state that in the second stage the
  rank of every candidate equals the number of candidates ahead of it
  (RankCounted) and that no two ranks are equal (RanksDistinct).
* Ownership. A buffer becomes owned only in the cycle after an occasion
  starts on it, stays owned while its occasion issues, while a job for it is
  offered and while rate recovery reads it, and is free in the cycle after
  none of these holds. An occasion never starts on a buffer that fills or
  whose first beat is accepted in that cycle. A buffer is never owned while it
  fills, a first beat waits while its buffer is owned or valid, and the CCE
  store is never written in an owned buffer. Together these give one release
  for every start: ownership can neither fall while an occasion issues nor
  rise again without a new start.
* Enumerator offer contract. Either enumerator offers a job only while its
  occasion issues, is not flushed and has jobs left, and only into a free
  output. Its output is valid exactly when a job was offered in the cycle
  before or a valid job was not taken, a job that is not taken stays
  unchanged, and an offered job carries the running occasion's number and
  buffer. The ownership proofs assume this contract in place of the
  enumerator.
* Scheduler rules. An occasion starts only while nothing issues or together
  with a flush (StartWhenIdle). In the ue build an occasion that issued with
  jobs left in one cycle still issues in the next unless it is flushed
  (IssueHeld). The scan build ends an occasion at its 96th decode with jobs
  left, so IssueHeld is not a rule there. The scheduler writes each
  occasion's end record once, within the depth of the end-record queue from
  its head, and never on two ports in one cycle (WriteInWindow, WriteOnce,
  WriteOncePerCycle).
* Hold after SCAN_LIMIT (Bingen-SCL Interface, sections 5.4 and 6). The
  checker keeps its own hold flag. The hold begins when an occasion on the
  buffer ends with SCAN_LIMIT, unless DISCARDn is written in that cycle or a
  GO without REUSE for the buffer is pending, and it ends when an occasion
  starts on the buffer, at DISCARDn, or when a GO without REUSE for the buffer
  is accepted. ABORT, a cancelled GO and a GO for the other buffer leave it in
  place. A held buffer stays owned (HeldKeepsOwned) and its valid flag stays
  clear (HeldStaysEmpty), and a buffer that is not held is released by the
  rule above (ReleasedNextCycle). In the ue build the hold never begins.
* bng_sc_leaf. A chained list request is always taken in the cycle it is
  offered, and only while a round is in flight. The request register is
  loaded by at most one source a cycle and is never overwritten while it
  holds an unaccepted request. A flip leaf never misses the cycle of a round
  (NoLateRound), never waits with nothing offered or in flight (NoFlipStall),
  and has found the rank that each round needs (RanksInTime). Every broadcast
  answers a request of the leaf, and the walk issues no step while a
  single-bit, RATE1 or SPC leaf has a selection pending. Each of these is also a concurrent assertion of
  bng_sc_leaf or bng_list.
* Leaf spacing of the walk (Bingen-SCL Decoder Core, section 5.2). A leaf
  with b information bits comes at least 2 max(1, min(7, b)) + 2 cycles after
  the previous leaf or the decode start (WalkSpacing). It rests on two
  helpers of the checker: the k-th broadcast since the previous leaf comes at
  least 2k + 2 cycles after it (HelperRoundSpacing), and a leaf ends with at
  least max(1, min(7, b)) broadcasts (HelperLeafRounds). The node labels and
  the code size are free in every decode, so the proof covers every frozen
  set and every N from 32 to 512, and the flags from bng_crc are free, so it
  covers early termination at any point. The covers show a single bit at
  exactly that spacing and a RATE1 leaf of eight or more bits one cycle
  behind it.
* CRC queue depth. At the required spacing the queue never overflows
  (QueueNeverFull) and a waiting leaf fits its entry (WaitingLeafFits). At
  the walk's spacing at most three leaves wait (WaitingLeaves), each of at
  most five bits (WaitingLeafBits). The covers reach six waiting leaves and a
  waiting leaf of six bits at the required spacing, and three and five at the
  walk's, so the bounds are exact for the queue and its visit bound.

The sizes of bng_ratrec_combine and bng_list_sort come from bng_pkg and cannot
be reduced, so both are proved at full size. bng_sched_endq is proved at depth
4 and at depth 8, the depth bng_sched builds. Occasion numbers and end-record
fields keep their full width.

6.2 Splitting the Selection Proof
---------------------------------

One solver call over the whole selection did not finish in ten minutes,
because the ranks are counts of comparisons and every survivor depends on all
120 of them. The proof is therefore split by assume-guarantee into calls of
one candidate or one survivor each. Task li asserts the rank lemmas of
candidate i, with RanksDistinct covering the pairs (i, j) for j from i + 1 to
i + 7 modulo 16 and, for i below 8, the pair (i, i + 8), so that the 120 pairs
are shared out evenly. The lemmas are asserted on the second stage, where the
rank is formed, against the checker's own count over its copy of the input.
Task rk asserts SurvivorRanked for survivor k and LatencyTwo, and assumes
every lemma. No lemma task assumes anything, so the argument is not circular,
and the survivor tasks are sound only because all sixteen lemma tasks pass.
The checker defines BNG_FV_LIST_SORT_LEMMA or BNG_FV_LIST_SORT_RANK to select
the task, and a simulation asserts all of the lemmas and survivors.

The whole-set forms SurvivorsCopied, SurvivorsDistinct, SurvivorsAscending and
OthersFollow follow from SurvivorRanked for k = 0 to L - 1. They are too large
for one solver call and are checked in simulation only.

6.3 Assumptions
---------------

Each proof assumes only what the neighbouring units guarantee by the
specification. In simulation the assumptions of sched_endq and ownership are
assertions of the checkers, so the neighbours are checked against them in
every test. Those of fifo are the FIFO's own assertions. The range of stored
LLRs follows from the saturation in bng_ingress and is not checked in
simulation.

==============  ===========================================================
Proof           Assumptions
==============  ===========================================================
fifo            no push while full, no pop while empty
ratrec_combine  stored LLRs in [-31, +31]
sched_endq      each occasion's record written once, within Depth of the
                head, and never on two ports in one cycle, proved on
                bng_sched by ownership/ue and ownership/scan
list_sort/rk    the rank lemmas of every candidate, proved by list_sort/li
ownership       GO writes at least two cycles apart, never refused and
                never with ABORT. Rate recovery reads a buffer only from
                the cycle after it accepts a job for that buffer, and holds
                no read while idle. Cores report only jobs of the head
                occasion, never more than were issued. The stream source
                holds TVALID and the beat until TREADY. The enumerator
                offers a job only while its occasion issues and has jobs
                left, into a free output, with that occasion's number and
                buffer, and holds it until accepted.
sched_enum      StartWhenIdle and IssueHeld, proved by ownership/ue
sched_scan      StartWhenIdle, proved by ownership/scan
sc_leaf         the walk controller starts and ends a decode only while the
                leaf is idle, issues the chunks of a node back to back and
                no step after a stop, and offers leaves of the sizes of the
                leaf set. bng_list is modelled by its handshake
                (bng_fv_list_model), with active slots filled from slot 0
crc_walk        code sizes from 32 to 512 at each decode start. bng_list
                is modelled as in sc_leaf, with active slots filled from
                slot 0. Labels, LLRs, flags from bng_crc and the result
                latch of bng_crc are free
crc_queue       a decode starts only while the queue is idle, a leaf has 1
                to 32 bits and keeps the spacing of the task. In place of
                bng_crc_table a visit takes one to four of the leaf's bits
                left, and a leaf of b bits ends by its visit of the bound
                in Bingen-SCL Decoder Core, section 5.1
==============  ===========================================================

In ownership/ue and ownership/scan the enumerator (bng_sched_enum or
bng_sched_scan) is replaced by a stub whose outputs are free within the offer
contract above. The scan stub can raise SCAN_LIMIT in any cycle, so a hold is
reached within a few cycles rather than after the 96th decode. Store reads
are tied off, because they play no part in ownership. The contract is
asserted on both enumerators in every simulation (bng_fv_sched_enum is bound
to bng_sched_enum and bng_sched_scan), and so is StartWhenIdle. IssueHeld is
asserted in the ue build only.

The ownership proofs and the enumerator proofs form assume-guarantee pairs.
ownership/ue proves StartWhenIdle and IssueHeld on bng_sched with the
enumerator free within its contract, and sched_enum proves the contract on
bng_sched_enum under those two rules. ownership/scan and sched_scan form the
same pair with StartWhenIdle alone. A proof of the scheduler with the real
enumerator did not close by k-induction, and abc pdr, run on that design
before the hold properties were added, proved 15 of its 22 properties in
eight minutes and left the rest open.

The pair is sound. Every property on both sides is a safety property, so a
failure of the joined design has a first cycle t in which the contract or a
rule fails. The rules in cycle t read only the scheduler's registers, abort_i
and the checker's own record of the cycle before. No enumerator output of
cycle t enters them, and remaining_o enters IssueHeld only through that
record. The contract of cycle t can always be met by an enumerator that
offers nothing and holds its output, so assuming it in cycle t excludes no
value of what the rules read in that cycle. ownership therefore proves the
rules in cycle t from the contract in the cycles before t alone, and the
rules hold in cycle t. sched_enum then gives the contract in cycle t from
the rules up to and including cycle t. It does need the rules of the same
cycle, because the ue enumerator gates its offer by flush_i and not by
issue_i, so OfferWhileIssuing in cycle t rests on IssueHeld in cycle t. This
is safe because the dependence runs one way only. bng_sched_scan gates its
offer by issue_i itself. The write rules and the ownership properties are
not assumed by any enumerator proof, so they hold in the joined design once
the contract holds in every cycle. Both proofs of a pair read the same RTL,
and the ownership proofs hold the other neighbours to the assumptions of the
table above, which each pair inherits.

Some proofs use helper assertions (names starting with Helper), which are
proved and simulated like the other properties. The bng_sched_endq proof has
four that tie the reference to the queue's storage. The ownership proofs have
HelperHold, which ties the checker's hold flag to the scheduler's, and
HelperStartConsumesValid, which states that a starting or running occasion's
buffer has its valid flag clear. For IssueHeld and the write rules they have
eleven more, which tie the scheduler's occasion numbers to the end-record
queue. The count of open end records equals the last GO's occasion number
less the head's, plus one, and stays below 8 (HelperOpenCount,
HelperOpenRange). The running, draining, starting and pending occasions lie
in that window, their records are not yet written, a draining occasion is
the head and differs from the running and pending ones, and no slot past the
last GO is full (HelperRunOpen, HelperPendingOpen, HelperRunUnwritten,
HelperPendingUnwritten, HelperDrainAtHead, HelperDrainFirst,
HelperPendingAfterRun, HelperStartAlone, HelperFullOpen). An occasion that
issues therefore has no record at the head (HelperIssueUnwritten).
sched_enum has HelperPipeIssuing, which states that a picked job waits only
while its occasion issues or is flushed. crc_walk has helpers that tie the walk
controller, the leaf and the model of bng_list together (a selecting leaf
holds the walk, the rounds of a leaf follow its kind and size, the order
finds its ranks ahead of the rounds), and crc_queue has
HelperBacklog, which bounds the sum of the visits left within the visit
bound, the waiting leaves and the cycles since the last leaf, and four on the
FIFO's pointers, the waiting entries, the leaf being visited and the first
leaf of a decode (with HelperSameGap in crc_queue/walk).

6.4 Faults
----------

make formal-faults applies each proof row of ``dv/formal/faults.tsv`` to a
copy of ``rtl/`` under the build folder and runs its proof, which must fail
with a counterexample. Every row is a deliberate bug planted in a copy, never
in ``rtl/``. It runs FORMAL_JOBS faults side by side. The base case of a
k-induction proof is deepened to 10 cycles in the copy, so that the failure is
a trace from reset. The table below gives the faults and the properties that
failed in the last run.

=========================  ==============  =====================================================
Fault                      Proof           Failed properties
=========================  ==============  =====================================================
fifo_push_lost             fifo/d4w3       FollowedLeavesInOrder
fifo_read_wrap             fifo/d3w2       engine failed, no trace written (see below)
fifo_count_stuck           fifo/d4w3       CountExact, EmptyExact
fifo_full_early            fifo/d4w3       FullExact
fifo_empty_late            fifo/d4w3       EmptyExact
combine_minus_128          ratrec_combine  NeverMinus128, SaturatingSum
combine_mask_ignored       ratrec_combine  SaturatingSum
endq_head_skips            sched_endq/d8   HeadInOrder, OfferedWhenWritten
endq_offer_unwritten       sched_endq/d8   OfferedWhenWritten
endq_field_swapped         sched_endq/d4   HelperEntry
own_run_late               ownership/ue    RunKeepsOwned
own_read_dropped           ownership/ue    ReadKeepsOwned
own_start_into_fill        ownership/ue    StartNotIntoFill
own_release_late           ownership/ue    ReleasedNextCycle
own_ready_ignores_owner    ownership/ue    FirstBeatWaits
endq_out_swapped           sched_endq/d8   LeaveIntact
endq_emit_unready          sched_endq/d8   EmitIsHandshake
own_offer_dropped          ownership/ue    ReadKeepsOwned
own_taken_on_discard       ownership/ue    TakenOnlyAtStart
ls_tie_swapped             list_sort/l0    RankCounted
ls_rank_flipped            list_sort/l5    RankCounted, RanksDistinct
ls_invalid_ahead           list_sort/l9    RankCounted
ls_metric_early            list_sort/r2    SurvivorRanked
ls_valid_dropped           list_sort/r7    SurvivorRanked
ls_out_early               list_sort/r0    LatencyTwo
own_hold_not_begun         ownership/scan  HeldKeepsOwned, HelperHold
own_hold_kept_on_discard   ownership/scan  HelperHold
own_hold_kept_on_fresh_go  ownership/scan  HelperHold
enum_offer_into_busy       sched_enum      OfferWhileIssuing
enum_job_buffer_stale      sched_enum      JobOfRunningOccasion
enum_offer_in_flush        sched_enum      OfferWhileIssuing
own_hold_not_owned         ownership/scan  HeldKeepsOwned
leaf_chain_as_first        sc_leaf/prove   FirstTakenWhenOffered
leaf_chain_as_sum          sc_leaf/prove   SumTakenWhenOffered
queue_one_short            crc_queue/      QueueNeverFull
                           contract
queue_entry_narrow         crc_queue/      WaitingLeafFits
                           contract
queue_depth_two            crc_queue/walk  QueueNeverFull
walk_leaf_each_round       crc_walk/prove  HelperGoSpaced
walk_count_doubled         crc_walk/prove  HelperLeafRounds, WalkSpacing
sched_start_keeps_run      ownership/ue    StartWhenIdle
sched_issue_paused_by_go   ownership/ue    IssueHeld
scan_start_keeps_run       ownership/scan  StartWhenIdle
scan_offer_into_busy       sched_scan      OfferIntoFreeOutput
scan_offer_in_flush        sched_scan      OfferWhileIssuing
scan_job_buffer_stale      sched_scan      JobOfRunningOccasion
sched_run_record_twice     ownership/ue    HelperDrainAtHead
sched_cancel_run_number    ownership/ue    WriteInWindow
=========================  ==============  =====================================================

For fifo_read_wrap abc pdr reports a counterexample, which yosys-witness then
fails to convert, so the run ends in an error after the engine's FAIL. The
fault run counts this as caught. Each proof stops at its first failing step,
so a property that would fail later is not listed when another property of
the same proof fails first. LeaveInOrder, StoreNotWrittenWhileOwned,
FillNeverOwned, HeldStaysEmpty, ValidFromOffer, HeldUntilAccepted,
WriteOnce, WriteOncePerCycle and the helpers other than HelperEntry,
HelperHold and HelperDrainAtHead are not seen failing here. FollowedInside
checks the checker's own count and
cannot fail through the RTL.

A fault in the rank logic of bng_list_sort must be caught by a lemma task,
because the survivor tasks assume the lemmas, and on such a copy a survivor
task alone may pass. The three faults in the scheduler's hold flag are
reported by HelperHold, which compares that flag with the checker's, and
own_hold_not_owned, which leaves the flag intact and drops it from the owned
flag, by HeldKeepsOwned.

make formal-faults took 4 minutes 22 seconds of wall time with FORMAL_JOBS =
4, and combine_minus_128 timed out in it. Run alone by make formal-faults with
the limit of twice FORMAL_TIMEOUT that run.sh gives ratrec_combine, it was
caught in 67 s. own_hold_not_owned, leaf_chain_as_first and leaf_chain_as_sum
are not part of that run and were caught when run alone by make formal-faults.
The two leaf faults offer a chained round as a first round or as a sum,
without its chain bit, while bng_list is busy.

The rows of the ownership, sched_enum and sched_scan proofs, 22 of them,
were run again after the scheduler rules and the write rules were added to
the ownership proofs (make formal-faults with those names, FORMAL_JOBS = 2).
Every row was caught, in 3 minutes 27 seconds of wall time. The failed
properties of own_offer_dropped and own_hold_not_begun in the table are from
that run and differ from the earlier one, because the added helpers change
the step at which the proof stops. sched_start_keeps_run and
scan_start_keeps_run let a start take effect without stopping the running
occasion. sched_issue_paused_by_go drops the issue signal in the cycle of a
GO write. sched_run_record_twice writes the running occasion's record when
it moves to the draining set as well as when it drains, and
sched_cancel_run_number writes a cancel record under the running occasion's
number. The three scan rows offer into a busy output, offer during a flush
and take the job's buffer from the wrong occasion.

The five faults of crc_queue and crc_walk were run alone by make formal-faults
with FORMAL_JOBS = 1 and FORMAL_FAULTS set to them, in 76 s to 96 s each. The
first three shrink the queue to five entries, its entries to five bits and,
at the walk's spacing, the queue to two entries. The last two give leaf_valid
at every broadcast of a leaf and double the bit count of a RATE1 leaf.
walk_leaf_each_round is reported by HelperGoSpaced, a helper of crc_walk,
which allows no round to be accepted in the cycle of a leaf_valid. A fault in
the CRC queue shows only once a leaf of 13 visits has been followed by several
short ones, and a fault in the spacing only once one leaf has followed
another, so run.sh deepens the base case to 24 cycles for crc_queue/contract,
32 for crc_queue/walk and 20 for crc_walk/prove, in place of 10.

Rows whose proof column reads sim:<target>:<assertion> check the concurrent
forms in simulation. Such a row is applied to a copy of the whole tree under
the build folder, and make <target> runs in the copy on SEED. The target may
carry make variables, and it stops at its first failure, as in the mutant
copies. The row is caught only when the target fails and the named assertion
is reported failing in one of the copy's logs. A build error, a run past
FORMAL_SIM_TIMEOUT (1,800 s) or a failure of any other check leaves it
uncaught. Verilator ends a simulation at the first failing assertion, so each
fault was chosen to make its own assertion fail first. make formal-faults
runs these rows with the proof rows, FORMAL_FAULTS=sim runs them alone, and
make mutants runs them in CI after its own rows (section 8).

The table below gives the simulation rows and the assertion that failed in
each, in make formal-faults FORMAL_FAULTS=sim.

=========================  ===========  ==========================================  =========================
Fault                      Unit         Test                                        Failed assertion
=========================  ===========  ==========================================  =========================
store_read_other_buffer    bng_ratrec   test-top-single                             StoreReadOwned
regs_ring_base_refused     bng_regs     test-top-registers                          ErroredWriteNoEffect
dma_issue_in_halt          bng_dma      test-top-registers                          NoIssueWhenHalted
lanes_write_read_stage     bng_sc       test-core CORE_TESTS=corners                NoWriteUnderRead
own_read_dropped_sim       bng_sched    test-sched-scan                             ReadKeepsOwned
ls_key_ignores_valid       bng_list     test-list-sort LIST_BENCHES=tb_list_sort    RankCounted
combine_unsigned_sum       bng_ratrec   test-ratrec                                 SaturatingSum
fifo_read_write_slot       bng_fifo     test-crc-lag                                FollowedLeavesInOrder
=========================  ===========  ==========================================  =========================

The first four rows are the assertions written in place of restating ones
(Bingen-SCL Design Review, R35). store_read_other_buffer inverts the buffer
select of the rate-recovery store read, so the store is read in the buffer
that the job does not own. regs_ring_base_refused loads RING_BASE on a write
that is refused because records wait behind HALT. dma_issue_in_halt starts
records while HALT is set. lanes_write_read_stage connects the step stage to
the write-stage input of the stage copies, so that a step writes the stage
it reads. It runs the corners test, whose first code has N = 64, because at
N = 512 the root step's write stage is 9, outside the stored stages, and
WriteStageStored fails first. dma_issue_in_halt did not fail reset_halt,
because that test sets HALT with the ring full, so no record can start in
either case.

The other four are concurrent forms of proof properties in four units.
own_read_dropped_sim plants the fault own_read_dropped of the proof rows,
which releases a buffer while rate recovery reads it, in the scan build's
scheduler of tb_sched_scan. ls_key_ignores_valid sorts invalid candidates by
their metric, combine_unsigned_sum zero-extends both operands of the
repetition sum, and fifo_read_write_slot reads the FIFO at the write pointer
(the CRC leaf queue in tb_crc_lag). ls_key_ignores_valid builds and runs
tb_list_sort alone, because a change of bng_list_sort also recompiles the
largest files of tb_list, which took most of the 575 s of a first run with
both benches.

6.5 Not Proved
--------------

No proof joins the scheduler with either enumerator itself. The scheduler and
each enumerator are proved apart, and their join rests on the
assume-guarantee argument of section 6.3. The ownership proofs keep the
assumptions on the register file, rate recovery, the cores and the stream
source of section 6.3, which are checked in simulation only. The whole-set
forms of the selection properties are checked in simulation only
(section 6.2).

The proofs of the CRC queue take the bound on the visits of a leaf (Bingen-SCL
Decoder Core, section 5.1) as an assumption in place of bng_crc_table. The
bound is asserted on every leaf in simulation (LeafVisitsBounded in bng_crc)
and not proved. A proof with bng_crc_table itself did not close: abc pdr ran
into the four-minute limit, and k-induction at depth 40 was stopped after
about three minutes. crc_queue proves the
depth of the queue and the width of its entries, but not that leaves leave
it in order, once and complete. A fault that held the pop for a cycle while a
leaf arrived was not caught by crc_queue/contract, and that row was left out
of the fault table. Order and completeness rest on the bit-exact comparison
of every decode with the model in make test. crc_walk models bng_list by its
handshake, as sc_leaf does. The start of a decode only while the CRC queue is
idle is assumed in crc_queue and asserted in simulation (StartWhenIdle in
bng_crc and bng_crc_queue).

The same checkers, compiled as concurrent assertions through the bind files
``dv/formal/bng_fv.f`` and ``dv/formal/bng_fv_core.f``, are part of every Verilator build of make test, and
they passed in both builds in the CI run of section 5.4. Of their concurrent
forms, only ReadKeepsOwned, RankCounted, SaturatingSum and
FollowedLeavesInOrder have been shown to fail on a planted fault in
simulation (section 6.4).

StartWhenIdle in the scan build and the ownership helpers added for
IssueHeld joined the concurrent assertions after that CI run. They passed in
make test-sched-scan and in the ue top-level tests single, go_go_go,
new_mid_search, abort_at_start, go_at_start, go_full and abandon_idle. The
rest of make test has not been run with them.

7. Mutants
==========

make mutants applies each row of ``dv/mutants/mutants.tsv`` to a copy of the
tree under the build folder and runs the row's test on the copy, which must
fail. The rows were drawn by ``dv/mutants/draw.sh`` (make mutants-draw) from
a fixed list of operators, half of them in control logic, and the file keeps
the old and new text of each row and the reason for every survivor. A copy
stops its test at the first error, and the result of the unmutated tree is
taken from make test on the same seed. The table below gives each row's test
and its outcome in the CI run of section 5.4.

=====  ============  ========  ===================  ================================
Row    Unit          Kind      Test                 Outcome
=====  ============  ========  ===================  ================================
M02    bng_sc        control   test-core            caught
M03    bng_sc        data      test-core            proved equivalent by eqy
M04    bng_sc        data      test-core            waived
M06    bng_list      control   test-core            caught
M08    bng_list      data      test-core            waived
M12    bng_crc       data      test-core            caught
M14    bng_core      control   test-core            caught
M15    bng_ingress   control   test-top             caught
M16    bng_ingress   control   test-top             caught
M17    bng_ingress   data      test-top             caught
M18    bng_ratrec    control   test-top             caught
M19    bng_ratrec    data      test-ratrec-cycles   caught by a test written for it
M20    bng_ratrec    data      test-top             caught
M21    bng_sched     control   test-top             caught
M22    bng_sched     control   test-top             caught
M23    bng_sched     data      test-top             caught
M24    bng_sched     data      test-top             caught
M26    bng_regs      data      test-top             caught
M27    bng_dma       control   test-top             caught
M28    bng_dma       data      test-top             caught
M29    bng_list      control   test-core            caught
M30    bng_list      data      test-core            caught
M31    bng_crc       control   test-crc-lag         caught by a test written for it
M32    bng_crc       control   test-core            caught
M33    bng_crc       data      test-core            caught
M34    bng_rntirec   control   test-crc-scan        caught
M35    bng_rntirec   data      test-crc-scan        caught
M36    bng_sc        control   test-core            caught
M38    bng_regs      control   test-top             caught
M39    bng_sc        data      test-core            caught
M41    bng_sc        data      test-core            caught by a test written for it
M42    bng_sched     control   test-sched-scan      open, redundant in reachable states
M43    bng_ratrec    data      test-top             caught
=====  ============  ========  ===================  ================================

M03 is proved equivalent by eqy on bng_sc_lane_fg. M04 changes only entries
past the node size, which no reader uses, and M08 changes a function only at
a stage where both sides return 1. Their reasons are given in full in
``dv/mutants/mutants.tsv``. M19, M31 and M41 survived their first tests and
are caught by the tests written for them (test-ratrec-cycles, the set-up
hand-off check, test-crc-lag, AllFlaggedLow, and test-core,
NoNodeAfterAllFlagged). M41 comes from the probe of section 7.1. M22 is caught
in the single test of test-top by the JobSizes assertion of bng_ratrec_code,
because the ue enumerator offers a job from reset whose fields hold their
random initial values. M43 is caught by random@5.

M42 survives test-sched-scan and is open, because the check it changes is
redundant in every reachable state. The start position found at GO never
lies on an AL without start positions, and the cursor moves only to lower
ALs, which have at least as many. eqy matches the register that holds the
check and cannot show the two equal, and no waiver is left.

7.1 Probe of Units with Few Rows
--------------------------------

Fifteen further faults were drawn in module files that held one row or
none, and in bng_regs, which held two: bng_sc_ctrl, bng_sc_leaf, bng_sc_order,
bng_sc_reduce, bng_chanbuf_setup, bng_list_sort, bng_crc_queue, bng_regs,
bng_dma, bng_sched_endq and bng_ratrec_combine. Each was drawn by ``dv/mutants/draw.sh`` with seed 2 into
a copy of the table, with one file of the unit and the unit's count raised by
one control or one data row, so the line and its fault were drawn and not
chosen. bng_chanbuf_llr has no line left to draw, because M14 holds its only
candidate. Each fault was applied by ``dv/mutants/run.sh`` to a copy under the
build folder, two at a time, and run against the test that the table's rules
give it. The table below gives the outcome, and for a survivor the reason.

=============================  =================================  ==============  ==============================
Line                           Change                             Test            Outcome
=============================  =================================  ==============  ==============================
bng_sc_ctrl.sv:349             chunk step condition negated       test-core       killed, no result (random)
bng_sc_ctrl.sv:225             stop at chunk 3 instead of 0       test-core       survived, added as M41
bng_sc_leaf.sv:449             first_held_q kept at accept        test-core       killed, HeldOnlyWhenValid
bng_sc_leaf.sv:321             bit_req default all ones           test-core       killed, ChainOnlyInFlight
bng_sc_order.sv:113            out_q reset to all ones            test-core       survived, equivalent
bng_sc_reduce.sv:75            capture_valid_q reset to 1         test-core       survived, equivalent
bng_chanbuf_setup.sv:38        label write condition negated      test-core       survived, equivalent
bng_list_sort.sv:47            invalid key {1, all ones}          test-list-sort  survived, equivalent by eqy
bng_crc_queue.sv:180           pending_o inverted                 test-core       killed, BroadcastsApplied
bng_crc_queue.sv:148           leaf pushed only when visited      test-core       killed, AnswerWasDue
bng_regs.sv:628                irq_set default all ones           test-top        survived, equivalent
bng_dma.sv:217                 issue pointer condition negated    test-top        killed, RingNeverOverfilled
bng_dma.sv:237                 aw_todo_q adds the address load    test-top        killed, AwTodoInFlight
bng_sched_endq.sv:59           full_q reset to all ones           test-top        killed, OfferedWhenWritten
bng_ratrec_combine.sv:43       repetitions subtracted             test-top        killed, SaturatingSum
=============================  =================================  ==============  ==============================

The survivors are the following:

* bng_sc_ctrl.sv:225 lets the walk go on after every path is flagged, up to
  the next leaf that is not RATE0 or the fourth chunk of a root step. The
  leaves are stopped, so the result is unchanged and only arrives later. It
  also survived test-top and test-crc-scan, the other tests of make test in
  the ue build that hold bng_sc_ctrl. The scan build's test-top was not run
  on it. NoNodeAfterAllFlagged (section 4) now catches it in the random
  test, the first of test-core. make mutants MUTANT_IDS=M41 killed the row in
  70 s, build of the copy included, on a machine loaded by other builds.
* bng_list_sort.sv:47 still gives every invalid candidate the same key, above
  every valid key, so the order is unchanged. eqy proves bng_list_sort equal
  to the tree's version (the row's note ``equivalent: eqy bng_list_sort``).
* bng_sc_order.sv:113 changes a reset value only. out_q is read only while
  count_q differs from need_q, which both reset to 0, and every start_i loads
  all of out_q.
* bng_sc_reduce.sv:75 gives one capture cycle after reset with
  capture_last_q low, so no done_o. The sums it changes restart at the next
  first chunk, and busy_o is high in a cycle in which no decode can run.
* bng_chanbuf_setup.sv:38 writes the labels in every cycle except the done
  cycle. The labeler is combinational on the stored mask and N, which are held
  from its start (InputsHeld) until the buffer is loaded again, so the labels
  are final from the cycle before done. A decode reads a buffer's labels only
  after its labels_done flag is set, and the labeler points at another buffer
  only after the next load_done.
* bng_regs.sv:628 sets bit WATERMARK of irq_latched_q, which neither the
  IRQ_STATUS read nor irq_o uses, because both take that bit from the DMA's
  level.

The four survivors of bng_sc_order, bng_sc_reduce, bng_chanbuf_setup and
bng_regs change the reset value or the update of a register that eqy matches
by name, so eqy cannot show them equivalent, and the reasons above were not
checked by a tool. Each of them also survived all 75 runs of test-top in the
ue build. They are not rows of the table.

8. Continuous Integration
=========================

CI runs ``.ci/run`` on a clean clone with an empty HOME. It installs py3gpp
with pip and any missing Debian package of the flow (make, diffutils, ccache,
util-linux), fails when an EDA tool is missing, and builds the model. make
lint, make elab and make formal then run beside the Verilator builds of the
unit and core benches and of both top-level testbenches. Every model is built
once, with coverage and through ccache, and every parallel step is sized from
nproc. make test VARIANT=ue and make mutants start when the ue models are
built, make test VARIANT=scan when the scan model is built, and make coverage
merges the data that both make test runs wrote. A check that fails is
reported and the others run to the end, and CI fails if any check failed.

make lint also runs make lint-top on the top-level testbench files of the ue
build, which took 58 s and 60 s of wall time in two runs here. After its own rows, make mutants runs the
simulation rows of ``dv/formal/faults.tsv`` (section 6.4), MUTANT_JOBS at a
time. Each row rebuilds one testbench model in its copy, and every C++ file
that the row leaves unchanged comes from the compiler cache, which make test
has filled by then. On this machine, shared with other builds, the eight rows
took 398 s of processor time (user and system) and 454 s of wall time, one at
a time with two compile jobs, in make mutants with MUTANT_TABLE naming a
table without rows. The C++ files that the rows change were already in the
cache in that run, and compiling them again by hand without the cache took
266 s more. A CI run, whose cache starts empty, therefore spends about 660 s
of processor time on the rows, about 5.5 minutes of wall time when two run
side by side on 2 processors. The three top-level rows take about 370 s of
it, mostly Verilator's translation of the top level (about 85 s each), and
lanes_write_read_stage about 160 s, because its change reaches 86 of the 312
C++ files of tb_core.

The CI run on a clean clone of commit 79d2cd3, with HOME unset, passed in
21.3 minutes (1,275 s) on 8 processors, with one layout of four threads
beside it. make formal took 299 s with four proofs side by side, and make
mutants 668 s for its 33 rows, followed by the eight simulation rows of the
planted faults, all caught. make test ran 78 top-level runs in the ue build
and 41 in the scan build. The run on a clean clone of commit 3dc74e8, which
lacks scan_both_finish and the type move of bng_sc_order and bng_crc_paths,
passed in 55.5 minutes (3,331 s) on 2 processors, held to two of the
machine's eight by taskset while make bler and make far ran on the other six.
There make formal took 1,237 s and make mutants 1,659 s. Most of the time
goes to the two top-level builds and to the rebuild of the top level in each
top-level mutant copy.

9. Gate-Level Checks
====================

make gls checks the netlist that make synth writes for the whole ue build
(``build/synth/ue/bng_top/bng_top.v``, or the file named by ``GLS_NETLIST``).
The netlist is simulated with the platform's ASAP7 cell models (RVT, typical
corner), which give each cell's function as gates and user-defined primitives
with zero delay. The CCE store macros are simulated with
``dv/gls/fakeram7_2048x39.sv``, because the platform's fakeram model ORs the
write data into the stored word and does not parse in Icarus. The target runs
outside CI. A missing netlist, tool or cell model, a compile error, a check
that fails or a run that prints no PASS line fails it.

9.1 Reset from X
----------------

make gls-reset runs ``dv/gls/bng_gls_tb.sv`` on the netlist in Icarus. Every
flop and RAM word starts at X, with no initial value. Every input is held at a
constant value: the stream and APB are idle, AWREADY and WREADY are high and
no write response arrives. The clock runs for 4 cycles with rst_ni high,
rst_ni is then held low for 8 cycles, and the clock runs for 100 cycles after
it rises. rst_ni is the block's only reset.

At every falling clock edge from the first one after rst_ni falls, every bit
of the 18 outputs (240 bits) must be 0 or 1. While rst_ni is low, every output
must also hold its reset value from Bingen-SCL Interface, section 2.
The control outputs are s_axis_tready_o, pready_o, pslverr_o,
m_axi_awvalid_o, m_axi_wvalid_o, m_axi_wlast_o, m_axi_bready_o and irq_o. The
data outputs (prdata_o, the AW fields, m_axi_wdata_o and m_axi_wstrb_o) have
reset values too, so no output is allowed to be X.

9.2 Top-Level Test on the Netlist
---------------------------------

make gls-test builds the top-level testbench of section 3 in Verilator with
the netlist in place of the RTL of bng_top, and runs test single
(``GLS_TEST`` names another). It decodes four jobs and checks the one
detection record, payload included, against the model. The define BNG_GLS
drops the Build parameter from the instance, because the netlist has none.
The property checkers of ``dv/formal/bng_fv.f`` and ``dv/formal/bng_fv_core.f`` and the cover points of
``dv/coverage/bng_cover_bind.sv`` are bound into RTL modules and read their
internal signals, so they are left out. The testbench's own assertions on the
ports stay in, and the testbench makes no other hierarchical reference.
Verilator compiles the platform's combinational cell models and ignores their
specify blocks. The two flop cells that make synth uses (DFFHQx4 and
DFFASRHQNx1) are taken from ``dv/gls/bng_gls_flops.sv``, which gives their
Liberty function, in place of the platform's user-defined primitives, because
Verilator mis-simulates those (section 9.3). A netlist with any other flop
cell does not build. Verilator simulates two states, so the flops start at
random values.

``GLS_RTL`` adds RTL sources to the build, so that the netlist of a unit can
run inside the RTL of the rest of the block. This works only for a unit that
bng_top instantiates without parameters (bng_ingress, bng_ratrec and
bng_reset_sync), because a unit's netlist has none.

Before each build the target counts the netlist's cells and estimates the
memory from the figures per cell measured on bng_sc_leaf (``GLS_ICARUS_KB``
and ``GLS_VERILATOR_KB``). A build that the memory available cannot hold is
not started, and the target fails. The estimate is made once, before the
build, so memory that other jobs take while it runs is not guarded.

9.3 Results
-----------

The table below gives the runs of make gls on the netlist of the whole ue
build (1,454,163 cells and 4 fakeram macros) that make synth wrote from commit
58fb589, and the runs that stand in for the top-level test on that netlist.
bng_sc_leaf, bng_sc_order and bng_sc_reduce have changed since that commit,
and make gls has not been run on a netlist of the present RTL. The unit
netlists below are of that commit too, and bng_ingress and bng_ratrec have not
changed since. Edited and partial runs were made with the variables named.
Times are wall-clock on this machine while other jobs shared it.

+------------------------------------+-----------------------------------------------+
| Run                                | Result                                        |
+====================================+===============================================+
| make gls-reset, whole netlist      | PASS, every output bit known at 109 falling   |
|                                    | edges and every reset value held at the 8     |
|                                    | with rst_ni low, compile 266 s and 15.0 GB,   |
|                                    | simulation 249 s and 5.5 GB                   |
+------------------------------------+-----------------------------------------------+
| make gls-reset, whole netlist with | not finished. The compile was stopped at 14.2 |
| RESETN and SETN of the 1,164 flops | GB when the memory available on the machine   |
| of bng_regs tied high (an edited   | fell below 0.7 GB, and was not repeated       |
| copy named by GLS_NETLIST)         |                                               |
+------------------------------------+-----------------------------------------------+
| make gls-test, whole netlist       | not run, the target estimated 32,661 MB       |
|                                    | against 18,913 MB available and refused the   |
|                                    | build                                         |
+------------------------------------+-----------------------------------------------+
| make gls-test, bng_ingress netlist | PASS at cycle 1,173 as on the RTL, build 641  |
| (1,186 cells) in the RTL of the    | s and 0.66 GB, run 0.5 s                      |
| rest (GLS_NETLIST and GLS_RTL)     |                                               |
+------------------------------------+-----------------------------------------------+
| the same, GLS_MACRO naming the     | FAIL, the detection record differs from the   |
| platform's fakeram model           | model                                         |
+------------------------------------+-----------------------------------------------+
| make gls-test, bng_ingress and     | FAIL with the platform's flop models, the     |
| bng_ratrec netlists (40,432 cells) | occasion writes no end record within 52,000   |
| in the RTL of the rest             | cycles of GO, build 1,042 s and 1.4 GB, run   |
|                                    | 78 s                                          |
+------------------------------------+-----------------------------------------------+
| the same with the flop models of   | PASS for single (cycle 1,173), multi, random, |
| ``dv/gls/bng_gls_flops.sv``        | big_e and rm_boundary, the same records and   |
|                                    | cycles as on the RTL, build 518 s and 1.3 GB, |
|                                    | each run under 3 s                            |
+------------------------------------+-----------------------------------------------+

The memory figures per cell were measured by hand on the netlist of
make synth TOP=bng_sc_leaf (128,405 cells), with iverilog as the target runs
it and with verilator --cc and the target's warning and X options. The Icarus
compile took 46 s and 1.35 GB, 10.5 KB a cell. Verilator took 645 s and
2.96 GB to translate the netlist to C++ (141 MB in 198 files), 23 KB a cell,
before any C++ was compiled. Its time grew faster than the cell count, from
about 10 s for bng_regs (6,895 cells). At these rates the whole netlist would
need about 33 GB, more than the machine's 23 GB, and its translation alone
would take over two hours, so the top-level test has not run on the whole
netlist.

To find where the run with the bng_ratrec netlist goes wrong, the netlist was
also run beside the RTL of bng_ratrec in the same test, through a bind kept
out of the tree that fed both the same inputs and compared their outputs every
cycle. After reset the two agree until cycle 588, where the RTL finishes its
first job and the netlist does not: its job_ready_o stays low and load_done_o
never rises. The result was the same with all flops starting at 0 or at 1 and
with three random seeds, so it does not come from the flops' initial values.
The same bind then compared the ports of the four sub-units of bng_ratrec.
With all flops starting at 0, the first difference is in frozen_o of
bng_ratrec_frozen, about 15 cycles after GO, while every input of that
sub-unit agrees, so the netlist of bng_ratrec_frozen appeared to build a
different frozen set from the same job.

The fault is in the simulation of the flop primitives under Verilator, not in
the netlist. The netlist of make synth TOP=bng_ratrec_frozen (6,826 cells) was
run beside its RTL in Verilator on 163 random jobs, and 24 cycles differed
(two frozen bits of a shortened job at N = 512). The stimulus and the RTL's
outputs of every cycle were then replayed on the same netlist with the same
platform cell models in Icarus, which simulates the primitives in four
states, and all 2,003 cycles agreed. A one-bit change to the replayed outputs
was reported, so the replay compares. In Verilator with the flop cells of
``dv/gls/bng_gls_flops.sv`` the netlist agreed with the RTL on every cycle.
These runs used a testbench kept out of the tree.

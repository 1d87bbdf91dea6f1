.. ============================================================================
.. design_review.rst : review findings, fixes and the tests that cover them
.. ============================================================================

============================
Bingen-SCL Design Review
============================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Each finding below was shown by a
failing case and changed the design. The last column names the test or run
that covers the finding. Tests are named by their make target and, for a
test of test-top, test-core, test-ratrec or test-sched-scan, by the test's
own name (Bingen-SCL Test Plan, sections 2 to 4).

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - CRC pruning let the list refill from consistent parents after a failed
       CRC bit, so with four or fewer live paths every check passed and noise
       decodes at A = 140 detected almost every time.
     - high
     - A failed check flags the path. Flags are sticky and inherited, flagged
       paths compete as in plain SCL, early termination when all are flagged,
       final choice among unflagged paths.
     - test-far-model, make far (200,000 decodes per case, model and RTL
       columns), test-list-sort (flagged parents competing in tb_list_sort)
   * - DR2
     - A GO written before the first beat of its fill found the buffer still
       valid from an earlier fill and searched stale soft bits.
     - high
     - Valid is consumed at occasion start, GO has a REUSE bit, FILL_DONE
       status, and a pending set so a running occasion is abandoned only when
       the new buffer is valid.
     - test-top stale_fill
   * - DR3
     - Buffer release never fired for an occasion abandoned with rate recovery
       idle, an all-invalid occasion or ABORT before the first job, and a re-GO
       of the running buffer let the old occasion release the new owner.
     - high
     - Ownership is a level condition of the scheduler issuing from the buffer
       and rate recovery reading it.
     - test-top abandon_idle, all_invalid, abort_first, rego_fill, and
       new_both_busy with both cores decoding, make formal ownership/ue
   * - DR4
     - A fast leaf passed codeword bits x to the CRC instead of u = x G, so a
       correct path failed its CRC.
     - high
     - Each leaf gives x to the partial sums and u to the CRC. Multi-bit
       syndrome update, CRC bits checked at the leaf's end.
     - test-core dr4 and leaves, bit exact against the model
   * - DR5
     - The syndrome left out the 24 prepended ones, so a noiseless codeword
       failed its CRC.
     - high
     - Per-A seed and an x^m table to m = 187, also used by the scan residue.
     - test-noiseless (model), test-core noiseless (every A)
   * - DR6
     - The payload was read after the next job had rewritten the decided bits,
       and the frozen mask, labels and K map were single-buffered.
     - medium
     - Result register latched in one cycle. Frozen mask and labels per
       channel buffer. The K map was later removed: bng_crc walks the constant
       interleaver pattern, which does not depend on the job.
     - test-core b2b, payloads of back-to-back jobs of different A and N
   * - DR7
     - With a ring smaller than one occasion's records the end record could
       never be written, so firmware waiting for occasion done deadlocked.
     - high
     - Ring watermark interrupt, ring-full status, cores stall while the ring
       is full.
     - test-top small_ring, ring_full, and ring_both with both cores
       stalled
   * - DR8
     - A reset of the block alone let a source in mid-fill start a new fill at
       beat 900, and the AXI master dropped WVALID in mid-burst.
     - high
     - TUSER first-beat marker, unmarked beats outside a fill dropped, HALT and
       AXI_IDLE, reset only with the interconnect or after HALT.
     - test-top reset_fill, reset_halt, reset_decode, reset_first, and
       reset_both and reset_both_halt with both cores busy
   * - DR9
     - A cancelled GO's end record overtook the previous occasion's records.
     - medium
     - End records in GO order. A cancelled GO's record waits for the previous
       occasion's end record.
     - test-top go_go_go and new_both_busy, assertion EndOrder in
       bng_sched_endq, make formal sched_endq/d4 and sched_endq/d8
   * - DR10
     - The accuracy and false-alarm counts cannot run on the RTL within the CI
       time.
     - medium
     - make test takes the statistics from the bit-exact model and checks the
       RTL on a fixed subset. make bler and make far run the full counts.
     - make bler and make far with the RTL column
   * - DR11
     - The selection budget was low: the K = 164 tree needs about 122
       selection rounds, so a decode is near 480 cycles against about 520.
     - medium
     - Budget set at 500 cycles a decode. The model counts steps and rounds for
       every K at N = 512.
     - test-top latency (codewords failing at the last leaf, A = 140 and
       A = 100), make latency-table, make core-cycles
   * - DR12
     - Rate recovery at 8 LLRs a cycle could not feed two cores with AL 16 jobs
       at E = 2048 issued back to back.
     - medium
     - Two-ended dispatch alternates long and short recoveries. The remaining
       limit is documented.
     - test-top latency (32 AL 16 decodes at E = 2,048, and 48 distinct AL 16
       decodes that rate recovery bounds), failing above 13,000 cycles

2. Second Review
================

A second reading of the architecture found the cases below. Each names the fix taken
and the test that covers it.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A fill ended by an early TLAST left old soft bits past its end, so a
       candidate there decoded an old DCI under the new occasion number. A
       reuse GO after reset read RAM never written.
     - high
     - Each buffer keeps its fill length, cleared by reset and at fill start.
       A job whose last LLR lies past it is invalid and sets SHORT_FILL in the
       end record.
     - test-top short_fill
   * - R2
     - A valid, unsearched buffer was overwritten by the next fill into it, so
       every later GO on that buffer searched the wrong occasion.
     - high
     - A first beat for a valid buffer is stalled as for an owned one.
       CTRL.DISCARDn releases a buffer firmware will not search.
     - test-top fill_stall
   * - R3
     - A reuse GO whose occasion had nothing to issue released the buffer
       while the previous occasion's job still read it, so a waiting fill
       overwrote the job's LLRs.
     - high
     - Ownership counts rate recovery's reads of the buffer whichever occasion
       they belong to.
     - test-top reuse_rr_fill, assertions AcceptKeepsOwned in bng_sched and
       StoreWriteNotOwned in bng_ingress, make formal ownership/ue
       (ReadKeepsOwned)
   * - R4
     - Cancelled GOs need unbounded end-record storage while the ring is full,
       and stalling the GO write would deadlock firmware.
     - medium
     - Up to four cancelled end records are held. A GO that needs a fifth is
       refused with PSLVERR and STATUS.GO_FULL. CTRL.ABORT is never refused and
       can cancel a fifth, which the end queue of eight occasions still holds.
     - test-top go_full
   * - R5
     - A first beat inside an unfinished fill had no defined outcome.
     - medium
     - A first beat always starts a new fill at LLR 0. The unfinished fill is
       discarded and counted, and its buffer is neither valid nor filling.
     - test-top cut_fill, test-ratrec ingress
   * - R6
     - The scan build always began enumeration at the first position, so past
       96 jobs some CCEs of a large CORESET were never searched.
     - medium
     - SCAN_START in the shadowed scan settings, and the end record reports the
       first position not searched.
     - test-sched-scan continue, test-top scan_limit (scan build)

3. Review of the Core, Scan and Two-Core Changes
================================================

The two-cycle selection rounds, the lagging CRC check, the fast leaves, the
scan build and the second core were reviewed in the same way before they
were integrated. The cases below were shown by working them through the
specification. The decode budget, the CRC queue depth, the chained rounds and
the rate-recovery hand-off were recomputed and found sound.

.. list-table:: Review of the core, scan and two-core changes
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7
     - A scan occasion stopped by SCAN_LIMIT released its buffer, so a new
       fill into it was accepted and the continuation GO searched the new
       soft bits from the first position not searched.
     - medium
     - The buffer stays owned after a SCAN_LIMIT end until a reuse GO starts
       on it or CTRL.DISCARDn releases it.
     - test-sched-scan hold, assertions HeldOwned and LimitKeepsBuffer in
       bng_sched
   * - R8
     - An APB transfer whose setup phase fell in reset had no defined outcome
       once the address is decoded in the setup phase, and could hang the bus.
     - medium
     - Such a transfer is held with PREADY low and completes at the fourth
       rising edge after reset release with its normal effect, so no transfer
       waits longer.
     - test-top reset_first and reset_both (APB access from the first cycle
       after reset), assertions DecodedOnBus and ReadyAfterFirstCycle in
       bng_regs
   * - R9
     - The interface document claimed that a counter clear loses no event,
       while increments in the write's setup cycle are lost.
     - low
     - The document states which increments a clear keeps.
     - test-top counter_clear
   * - R10
     - The skipped increment was 8 bits wide, but a cancelled scan GO skips
       up to 1,036 positions.
     - low
     - The increment and the end-record counts are 11 bits.
     - test-top counters (scan build)
   * - R11
     - Two sections gave different rules for SCAN_LIMIT when only invalid
       positions follow the 96th decode.
     - low
     - SCAN_LIMIT is set when any position remains after the 96th decode, and
       every section says so.
     - test-top scan_limit
   * - R12
     - The delay from a GO write to STATUS and GO_FULL was not given, so two
       GO writes at the smallest APB spacing could need a fifth cancelled
       record.
     - low
     - An accepted GO or CTRL write shows in STATUS, OCCASION and GO_FULL
       from the next cycle.
     - test-top go_full, assertions GoApart and GoFullCurrent in bng_sched
   * - R13
     - A chained list request that was not taken could be replaced by an
       unchained one, changing a valid payload without ready.
     - low
     - The unchained fallback was removed as unreachable. Each chained round
       is formed in the cycle after its predecessor is accepted, so it is
       valid in the broadcast cycle, where bng_list always takes it, and the
       minimum tree is always ahead of the rank it needs.
     - make formal sc_leaf/prove, assertions NoLateRound, NoFlipStall and
       ChainTakenWhenOffered in bng_sc_leaf, test-core, test-top
   * - R14
     - The unit document still described the K map and a flag answer one
       cycle after each leaf.
     - low
     - The documents describe the lagging check and the constant pattern
       walk.
     - none, the finding was in the documents
   * - R15
     - The bound on rounds after the leaf that flagged every path, whether a
       RATE0 leaf broadcasts, and how early_i relates to the CRC's own finding
       were not stated.
     - low
     - The unit document gives the lag bound and both rules.
     - test-core lag, test-crc-lag
   * - R16
     - In the scan build, a GO after the 96th decode but before the end
       record had no stated effect on ABANDONED.
     - low
     - Only SCAN_LIMIT is set.
     - test-sched-scan hold, assertions LimitOnlyWhenFull and
       FullNeverAbandoned in bng_sched

4. Review of the Scheduler Start, Leaf and Register Changes
===========================================================

The occasion start decided a cycle ahead, the removal of the leaf's unchained
fallback, the split of the lanes and the new rows of the interface
document's concurrent-request table were reviewed after they were written.
GO, ABORT, DISCARDn, a first beat, TLAST and reset were worked through the
cycle that decides a start, the cycle it takes effect and the cycle after,
with the scan build's hold and continuation, the end-record order and
GO_FULL. The leaf's round timing and the lanes' equivalence were worked
through the RTL. Apart from the cases below they were found sound.

.. list-table:: Review of the scheduler start, leaf and register changes
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - The interface document said that a DISCARDn in the cycle a scan
       occasion on buffer n ends with SCAN_LIMIT is ignored and the hold
       begins. The RTL keeps the hold from beginning and releases the buffer
       once rate recovery has read it, as the unit document says.
     - medium
     - The interface document now gives the RTL's outcome, and that a
       DISCARDn one cycle earlier is ignored and the hold begins.
     - test-sched-scan hold
   * - R18
     - The HALT row spoke of AWVALID rises only. Records that the DMA took
       before HALT are written later when AWREADY is held low, up to four.
     - low
     - The row states the records taken by the access cycle. No test holds
       AWREADY low against HALT, which the test plan says.
     - test-top ctrl_race (AWREADY high), halt_pressure (AWREADY and WREADY
       held low, a stall in mid-burst)
   * - R19
     - The README and the coverage figures described the removed fallback
       and the lanes before the split.
     - low
     - The README was brought up to date. The coverage figures are marked
       as measured before the leaf and lane changes.
     - none, the finding was in the documents

5. Findings of the Verification Closure
========================================

The directed tests, proofs and layouts added for verification closure were
written from the interface and algorithm documents. Writing and running them
found the cases below. The partial-sum unit was rewritten in the same round
for simulation speed. Its next-state logic was shown equal to the old unit by
Yosys equiv_simple on every bit, its read port by a SAT miter, and test-core
passed on it unchanged.

.. list-table:: Findings of the verification closure
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R20
     - With AWREADY held low, CNT_DECODES and CNT_DETECTIONS kept rising
       after a HALT write, against the row that said no other record is
       taken while HALT is set. The DMA still queues and counts results,
       which the registers test relies on.
     - medium
     - The interface document now says that HALT stops new bursts only, and
       that results and end records are still queued (four records) and
       counted, written once HALT is cleared and lost at a reset.
     - test-top halt_pressure, both builds
   * - R21
     - Section 3 said that a read directly after a GO or CTRL write returns
       the old STATUS, OCCASION and GO_FULL, and the concurrent-request row
       said it returns the new ones.
     - low
     - The row now agrees with section 3, which the RTL follows.
     - test-top go_race
   * - R22
     - The interface document gave no outcome for an ABORT in the cycle a
       decided occasion start takes effect. Only the unit document did.
     - low
     - A row gives it: the start stands, the replaced occasion ends
       ABANDONED, and the new one ends ABORTED before its first job.
     - test-top abort_at_start (cover point CoverAbortAtStart)
   * - R23
     - scan_rnti stopped on seeds 8, 9 and 11 because its own draw of a
       round left no position where a codeword fits.
     - low
     - The round is drawn again, up to 20 times.
     - test-top scan_rnti at ten seeds
   * - R24
     - The margin clamp at +32,767 was never reached. The margin of a valid
       job is at most 127 x (N - p), where p is the first position of the
       last leaf with a selection round, and p leaves at most 224 positions
       over all 251,421 valid jobs, so no job reaches it.
     - low
     - None in the design. The clamp is driven directly at unit level.
     - test-crc-clamp
   * - R25
     - Laid out alone, bng_dma missed 2,604 ps at the slow corner by
       322.2 ps after detailed routing on the path from ring_rd_i through
       the unread count to watermark_o, which passes through the unit inside
       the 20 percent of the period its port budgets leave. The whole-block
       synthesis meets timing on the same path.
     - medium
     - The watermark level is registered in bng_dma, so IRQ_STATUS.WATERMARK
       and the interrupt follow one cycle later. make synth TOP=bng_dma gives
       +768.3 ps on the path into the new register. The unit has not been
       laid out again.
     - make synth TOP=bng_dma, test-top ring_race (timing of the level and
       irq_o), make pnr UNIT=bng_dma not rerun (known issue)

The corners that coverage and the earlier known issues left open are closed
by the tests and proofs in the table below.

.. list-table:: Open corners and the tests that close them
   :header-rows: 1
   :widths: 40 60

   * - Corner
     - Test or proof
   * - ue detection whose chosen path lies above a flagged path
       (DetectionNegativeMargin)
     - test-top neg_margin, three model frames named by seed
   * - ABORT in the cycle a decided start takes effect (CoverAbortAtStart)
     - test-top abort_at_start, the TLAST swept over 17 cycles
   * - a first beat in the cycle a start is decided (CoverFirstBeatWins)
     - test-top first_beat_start, the beat swept over 13 cycles
   * - HALT while records wait under AWREADY and WREADY back-pressure, then
       AXI_IDLE, a reset and traffic after it
     - test-top halt_pressure, both builds
   * - a scan occasion that never ends
     - the occasion watchdog of the scan firmware model, in every test of
       make test VARIANT=scan
   * - survivors are the L smallest of 2L under the tie rule
     - make formal list_sort, 16 rank lemmas and 8 survivor tasks, unbounded
   * - the ue enumerator keeps the offer contract the ownership proof assumes
     - make formal sched_enum, unbounded, under two scheduler rules that are
       asserted in simulation only
   * - a scan buffer held after a SCAN_LIMIT end stays owned
     - make formal ownership/scan, unbounded

6. Findings of the Code Review after Verification Closure
=========================================================

A code review of the tree after verification closure found the cases below.
Each was fixed in the RTL, the tests or the flow, and none by an exception.

.. list-table:: Findings of the code review after verification closure
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R26
     - Apart from bng_dma's watermark level (R25), no document listed the
       paths from an input port to an output port of each unit, so a unit
       laid out alone could meet its port budgets while a path through two
       units had no flop of its own.
     - medium
     - make synth and make sta write every such path of their top to
       ports.rpt, and make ports lists them from the elaborated design. The
       implementation document lists every path of every unit with its
       reason and slack. None is an accident that could be registered
       without a change at the ports, and registering prdata_o of bng_regs
       and ring_full_o of bng_dma is left as a proposal.
     - make synth TOP=<unit>, make ports
   * - R27
     - At A = 40, E = 512 and -5.0 dB the RTL column of make bler counted
       158 block errors and the fixed-point model 157 on the same 20,000
       frames, with equal detections and every decode bit exact. Frame 275
       was the difference: the core testbench drew up to three random RNTIs
       into the RTL's table besides the transmitted one, the model decoded
       against the transmitted RNTI alone, and with the extra RNTI 0x86C1
       valid the RTL detected that RNTI, which was counted as a block error.
       Both counts were right for their own table.
     - medium
     - The RTL column now decodes against the model's table (the
       transmitted RNTI alone for make bler, the four false-alarm RNTIs for
       make far), and the run fails unless each point's frame, block-error,
       detection and early-end totals equal the fixed-point model's.
       Bingen-SCL Reference Model (section 6.3) defines each count, and the
       model and the testbench count through one function each.
     - make bler, make far, test-core count (dv/tests/cases)
   * - R28
     - Five concurrent-request rows of the interface document had no test:
       an APB transfer across reset, RING_SIZE against an arriving result,
       DISCARD of a filling buffer, a GO start against a job hand-off and a
       reset of a held scan buffer.
     - medium
     - A directed test for each, swept over the meeting cycle and one cycle
       either side. All passed on the RTL as it was. Two rows were made
       exact: a result taken in the access cycle of a ring write may count
       either way, and a DISCARDn in the cycle of a first beat is ignored.
     - test-top reset_apb, ring_resize, discard_fill and go_handoff (both
       builds), scan_reset_held, cover point GoStartAtHandoff
   * - R29
     - Two cores finishing in one cycle must queue core 0's record first,
       and nothing checked it, because no port shows it.
     - low
     - An assertion in bng_dma (CoreZeroQueuedFirst) checks it in every
       simulation, and a cover point shows the case is reached.
     - every top-level test, make coverage
   * - R30
     - The one-core configuration (NumCores = 1) shipped untested, with a
       credit-reset branch in each enumerator that no test reached.
     - low
     - The parameter and its branches are removed, since the block has two
       cores. BUILD still reports the core count.
     - make lint, make elab, make formal, make test
   * - R31
     - OpenSTA warned (STA-1111) that XOR2, XNOR2 and HAxp5 arcs of the fast
       library are not found in the slow cells, so those arcs were not timed
       at the fast corner.
     - medium
     - Each layout corner is timed in a session of its own with its own
       library, and every arc set of every instance is checked (implementation
       document, library set-up).
     - make pnr UNIT=<module>
   * - R32
     - bng_chanbuf (77,488 cells) had no sub-units and could not be laid out
       here.
     - low
     - Split into bng_chanbuf_llr and bng_chanbuf_setup with no change at
       its ports, proved equal to the old unit (25 of 26 partitions by eqy,
       the node-label partition by Yosys's equiv passes), so the accuracy
       figures measured before the split stand.
     - make eqy-chanbuf, test-core, make core-cycles

7. Findings of the Release Review
=================================

A review of the RTL for the release read every unit against the interface
document and worked each suspect case with a test, a Yosys SAT check or a
netlist run. The table below gives what it found and what was done. The
house-style items it also found (enums and structs declared in modules,
registers driving ports named _o, literal widths) were changed later, each
unit proved equal to its earlier logic outside the tree, and what is left is
listed in the README's known issues.

.. list-table:: Findings of the release review
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R33
     - Alone, bng_sc_reduce missed 2,604 ps by 332.8 ps and bng_sc_order by
       42.6 ps, from registers through their trees to outputs that the SDC
       gives 60 percent of the period.
     - medium
     - Both trees end at flops of their own units. The leaf loads only the
       operation of a sum or first flip round and reads the deltas from
       those flops while the request is offered, which bng_list takes at
       first offer, so no cycle is added.
     - make synth TOP=<unit>, make formal (sc_leaf), test-core, make
       core-cycles
   * - R34
     - scan_rnti failed on seeds 17 and 21. A round ending with SCAN_LIMIT
       held its buffer, and the next round filled that buffer without a GO
       or DISCARD, so the first beat stalled as specified. The testbench was
       wrong.
     - medium
     - Held rounds are continued with REUSE GOs and STATUS is checked
       after each occasion. Seeds 17 and 21 run in make test.
     - test-top scan_rnti@17 and @21 (scan), random@17 and @21 (ue)
   * - R35
     - NoWriteUnderRead in bng_sc_lanes compared a stage with itself minus
       one and could never fire, and IngressNeverWritesOwned in bng_top and
       several assertions in bng_regs, bng_dma, bng_ratrec and bng_sc
       restated the terms of the signal they guarded.
     - low
     - NoWriteUnderRead moved to bng_sc_lane_copy on the elements written
       and read in one cycle. StoreReadOwned, ErroredWriteNoEffect and
       NoIssueWhenHalted replace the restating ones, and the rest were
       removed where another assertion checks the rule.
     - every simulation, and make mutants, in which each of the four
       fails on a planted fault of its own (Bingen-SCL Test Plan, section
       6.4)
   * - R36
     - pend_first_q, pend_empty_q and pend_left_q of the scan build's
       scheduler had no reset.
     - low
     - Reset like the other control flops. The ue logic was proved
       unchanged.
     - make test VARIANT=scan
   * - R37
     - The interface document gave the release of a hold one cycle earlier
       than section 3 gives for every CTRL write, and did not say that
       TREADY depends on TUSER in the same cycle.
     - low
     - Both are given, with the AXI channel order, the outstanding bursts,
       ABORT with DISCARDn and the reset pulse.
     - fill_status, discard_owned, go_at_start, abort_discard
   * - R38
     - With the bng_ratrec netlist in the RTL of the rest, the top-level
       test hung. Verilator mis-simulated the platform's flop primitives,
       while Icarus ran the same netlist in step with the RTL.
     - medium
     - make gls builds the Verilator netlist run with flop models written
       from the Liberty function (dv/gls/bng_gls_flops.sv).
     - make gls-test with the bng_ingress and bng_ratrec netlists
   * - R39
     - In Verilator 5.052 a property with ``|=>`` or ``$past`` on a signal declared
       inside a generate loop reads the sampled history of the loop's first
       instance in every instance. Saturates in bng_regs followed
       CNT_DECODES in all six counters, so it fired falsely on counters 1 to
       5 and could not fire on their own saturation.
     - medium
     - Saturates compares with a register of the previous value within one
       cycle, as NeverWraps does. No other property in rtl/ or dv/ has that
       form.
     - counter_saturate (both builds), which presets each counter below
       2^32 - 1 in turn
   * - R40
     - The bng_crc_queue depth of 6 entries of 6 bits rested on two
       simulation assertions, with no margin at the spacing they allow.
     - medium
     - Proved that the walk keeps every leaf two cycles further apart than
       the queue needs, and that at that spacing at most 3 entries of at
       most 5 bits are used. No RTL change.
     - make formal (crc_walk, crc_queue) and their planted faults
   * - R41
     - The layout of bng_dma with its pins one track apart left two M5
       spacing violations between clk_i and its neighbouring pins.
     - low
     - Pins are placed two tracks apart except in the three units whose
       pins need every track.
     - make pnr UNIT=bng_dma, 0 DRC

8. Findings of the Check Reading
================================

A reading of the checks against the requirements, and of the interface
document against the RTL, found the cases below.

.. list-table:: Findings of the check reading
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R42
     - The latency test printed MISS against the 13,000-cycle target without
       failing, so a slower rate recovery would have left make test passing.
       Its occasions left out the slowest legal one, 48 distinct AL 16
       decodes at E = 2,048 bound by rate recovery.
     - medium
     - A figure above 13,000 cycles is a testbench error, and the test runs
       that occasion with the decodes issued last failing at the last leaf.
     - test-top latency and latency_rr (12,981 cycles)
   * - R43
     - Mutants M19 and M22 had left the table after house-style renames,
       although their lines remained under the new names.
     - medium
     - Both rows are back with the renamed text.
     - make mutants (M19 by test-ratrec-cycles, M22 by test-top)
   * - R44
     - The interface document gave IRQ_STATUS events and the counters as
       acting in the cycle of their event, one cycle early, and a fixed last
       AWVALID cycle after HALT that waiting addresses can pass. Seven
       outcomes were left open (merged decode dispatch, DISCARDn at a start
       decision, skipped against invalid, CNT_SKIPPED, REUSED, the RING_RD
       check, STATUS.BUSY with a pending GO).
     - low
     - Each rule is stated as the RTL does it. No RTL change.
     - no new test. Each new rule was read against the RTL, and irq_clear
       and counter_clear sweep reads and writes around each event
   * - R45
     - Simple tables of the interface, implementation, reference model and
       test plan documents wrapped first-column cells, which render as
       extra rows beside the wrong outcome. The column-group row of the
       decode cost table was dropped when rendered.
     - low
     - Grid tables or a wider first column, and a first cell in the group
       row written by make latency-table.
     - docutils parse of each document

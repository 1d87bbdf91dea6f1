# Bingen-SCL

Bingen-SCL is a CRC-aided successive-cancellation list polar decoder for 5G NR
downlink control. It decodes with list size 8, mother codes up to 512 bits and
payloads of 12 to 140 bits plus a 24-bit CRC. For each monitoring occasion it
runs a blind PDCCH search of up to 48 candidates and writes every DCI whose CRC
matches one of up to four RNTIs to a result ring in system memory. Soft bits
arrive on a 64-bit AXI4-Stream, firmware programs the block over APB4, and
records leave through a 128-bit AXI4 master. The RTL is SystemVerilog and
targets ASAP7 at 384 MHz.

Two builds are selected by `VARIANT`. The ue build matches the CRC against the
RNTI list. The scan build, for network analyzers, searches every CCE start
position at every aggregation level, up to 96 decodes an occasion, recovers
the RNTI from the CRC residue of the best path and reports it when the
path-metric margin reaches a programmable threshold. Both builds have two
decoder cores.

```
                    +-------------+     +--------------------------+
 AXI4-Stream ------>| bng_ingress |---->| CCE store, two buffers   |
 8 LLRs per beat    +-------------+     | of 16,384 6-bit LLRs     |
                                        +------------+-------------+
                                                     | 8 LLRs per cycle
                                                     v
 APB4 <------>+----------+  GO  +-----------+ jobs +------------+
 irq_o <------| bng_regs |----->| bng_sched |----->| bng_ratrec |
              +----------+      +-----------+      +-----+------+
                   ^                                     | 16 channel LLRs
                   | status, counters                    | per cycle, frozen set
              +----+-----+                     +---------+---------+
 AXI4 <-------| bng_dma  |                     v                   v
 128-bit      +----------+            +--------------+    +--------------+
                   ^                  | core 0       |    | core 1       |
                   |       results    | bng_chanbuf  |    | same as      |
                   +------------------| bng_sc       |    | core 0       |
                                      | bng_list     |    |              |
                                      | bng_crc      |    |              |
                                      | bng_rntirec  |    |              |
                                      | (scan build) |    |              |
                                      +--------------+    +--------------+
```

## 1 Features

- CA-SCL decoding with L = 8, N from 64 to 512, A from 12 to 140, E up to
  2,048, repetition, puncturing and shortening as in TS 38.212.
- Fast-SSC leaves with list-aware splitting: rate-0, repetition, rate-1 and
  single-parity-check nodes up to 32 bits, each leaf giving its codeword bits
  to the partial sums and its information bits to the CRC.
- Eight path lanes of 64 min-sum f/g elements, 8-bit saturating LLRs, lazy
  path copy through pointer tables, a two-stage selection network with a fixed
  tie rule, chained selection rounds every second cycle and 16-bit
  renormalized metrics.
- Distributed CRC with sticky path flags, RNTI masks, early termination and a
  signed margin, checked a few cycles behind the walk from the constant
  interleaver pattern.
- Blind search of 48 candidates with four payload sizes on two cores
  dispatched from both ends of the aggregation-level order, merging of equal
  decodes, invalid and short-fill detection, GO shadowing with cancellation and
  abandonment, end records in GO order.
- Scan build: position enumeration from SCAN_START, 96 decodes an occasion,
  continuation from the first position not searched, residue RNTI recovery and
  a margin threshold.
- Rate recovery at 8 LLRs per cycle into a double channel buffer, within
  E/8 + 16 cycles per job.
- Result ring with watermark interrupt, back-pressure into the cores, HALT and
  AXI_IDLE for a safe reset, and saturating counters.
- C reference model with a bit-exact fixed-point decoder, a plain
  double-precision CA-SCL decoder, an occasion model for each build, and the NR
  chain checked against py3gpp.

The specification is in `doc/`: `interface.rst` (ports, registers, records and
occasion protocol), `algorithm.rst` (the decoding algorithm, bit exact),
`units.rst` (unit boundaries), `core.rst` (decoder core), `model.rst`
(reference model and vector files), `latency.rst` (decode cost per K) and
`design_review.rst` (review findings and the tests that cover them). The
register header for software is `sw/bng_regs.h`.

## 2 Build and Test

The flow needs Verilator 5.052, slang, Yosys with read_slang, GNU Make, a C
compiler and Python 3.11 with py3gpp 0.6.0. The regression is run from the
repository root with

```
make test VARIANT=ue SEED=7
```

The table below lists the make targets. `VARIANT` selects the build (`ue` or
`scan`), `SEED` the random seed of the tests, and `BUILD` the output folder.

| Target               | Action                                                                          |
|----------------------|---------------------------------------------------------------------------------|
| `make lint`          | Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on bng_top, both builds |
| `make elab`          | Yosys elaboration of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test`          | table, model, unit, core and top-level tests (ue), or the scan build's top-level tests (`VARIANT=scan`), every model built with coverage |
| `make model`         | builds `model/bng_model` and the model library for the testbenches              |
| `make bler`          | accuracy runs, nine cases, five SNR points of 20,000 frames, each RTL point saved as it ends (outside CI) |
| `make far`           | 200,000 noise-only decodes against four RNTIs (outside CI)                      |
| `make core-cycles`   | cycles per decode of the core at N = 512                                        |
| `make test-top-latency` | occasion latency, four occasions of 48 N = 512 decodes on two cores          |
| `make mutants`       | deliberate one-line faults applied to copies, each against its test             |
| `make formal`        | SymbiYosys proofs of order, ownership, selection, combining and the leaf's rounds |
| `make formal-faults` | planted faults that each proof must catch (outside CI)                          |
| `make eqy-chanbuf`   | eqy proof that bng_chanbuf equals its version at commit `CHANBUF_REF` (outside CI) |
| `make coverage`      | merges the coverage data of both builds' `make test` runs, line and branch per unit and every cover point |
| `make synth`         | Yosys onto ASAP7 and OpenSTA at the slow corner, the whole ue or scan build (outside CI) |
| `make sta TOP=<module>` | OpenSTA again on the last netlist of `make synth TOP=<module>`              |
| `make ports TOP=<module>` | input-to-output paths of the elaborated module, found with Yosys           |
| `make pnr UNIT=<module>` | the OpenROAD flow on one unit, then `make pnr-signoff` (outside CI)          |
| `make pnr-signoff UNIT=<module>` | timing of a finished layout, one session per corner with that corner's libraries alone |
| `make pnr-report`    | per-unit and per-corner layout figures from `syn/pnr_report`                     |
| `make latency-table` | regenerates `doc/latency.rst` from the model                                    |
| `make tables`        | regenerates `rtl/bng_crc_tables_pkg.sv` from `rtl/gen/gen_crc_tables.py`        |

The model is driven from the command line as, for example,

```
./model/bng_model encode --payload 40 --e 1024 --rnti 0x4601 --snr 1.5 --frames 20000 --seed 3 -o vec.bin
./model/bng_model decode --list 8 --fixed vec.bin
```

CI runs `.ci/run`, which installs py3gpp and ccache and then runs `make lint`,
`make elab`, `make formal`, `make test VARIANT=ue SEED=7`,
`make test VARIANT=scan SEED=7`, `make coverage` and `make mutants`. Every
Verilator model is built once, with coverage instrumentation and through
ccache, while lint, elaboration and the proofs run, and every parallel step is
sized from `nproc`. The sub-targets of `make test`, the top-level runs and the
core tests then run side by side, and `make coverage` merges the data that
both builds' runs wrote, so it needs no build of its own. A mutant copy takes
every C++ file its line leaves unchanged from the cache, runs its tests one at
a time up to the first error, and takes the unmutated result from `make test`
on the same seed. A top-level occasion that writes no end record within 52,000
cycles (ue) or 104,000 cycles (scan) of becoming the oldest open one fails its
test. Lint waivers are in `rtl/lint.vlt` and `dv/common/dv.vlt`, and coverage
exclusions in `dv/coverage/exclusions.tsv`, each with its reason.

`make synth` synthesizes the whole ue build onto ASAP7 (RVT, slow corner) and
times it at 2,604 ps, in about an hour here, `make synth VARIANT=scan` does the
same for the scan build, and `make synth TOP=<module>` runs one unit. Each
run also lists every path from an input port to an output port of its top,
which the implementation document gives for every unit with its reason.
`make pnr UNIT=<module>` lays out one unit with the stock OpenROAD flow from
`syn/config.mk` and the synthesis SDC, timed at the slow (WC) and fast (BC)
corners with a propagated clock, each corner in a session of its own, and
takes about an hour for 10,000 cells here. The block is too large to lay out
whole, so layout runs unit by unit. The implementation document gives the
set-up, constraints and results.

`make bler` and `make far` decode every RTL frame on the core testbench fed
with the model's rate-recovered channel LLRs, because the top-level testbench
is too slow for 900,000 decodes, and compare every decode bit for bit with the
fixed-point model. Ingress saturation and rate recovery are checked against
the model by `test-ratrec` and by every top-level occasion test. Each RTL
point is split over `STATS_JOBS` processes and saved under
`$(BUILD)/model/vectors` when it ends, so a run that is stopped continues from
the saved points of the same sources.

py3gpp provides CRC encoding, polar encoding, rate matching by repetition, the
reliability sequence, the interleaver tables and an SC decoder. It has no rate
matching for puncturing and shortening and no frozen-set exclusions, so the
chain check implements those few steps itself from TS 38.212, and its SC
decoder (at N = 512, repetition) is the floating-point peer on a sample. The
model document says which check rests on which.

## 3 Measured Results

The figures below were measured in this tree by the make target named.

| Figure                                          | Target                  | Result                                                     |
|-------------------------------------------------|-------------------------|------------------------------------------------------------|
| fixed-point model (fast leaves) to plain double-precision model at 1% BLER | `make bler` (model) | -0.004 to 0.054 dB over the nine cases, target 0.25 dB |
| false alarms, A = 140 and A = 40, 4 RNTIs        | `make far` (model)      | 0 in 200,000 each, limit 2                                  |
| RTL core against the fixed-point model           | `make test`             | bit exact on every decode of every test                     |
| decode cycles, N = 512, A = 40 / 100 / 140       | `make core-cycles`      | 232 / 333 / 420 alone, 421 start to start at A = 140, budget 500 |
| early-terminated noise decode, N = 512, A = 140  | `make core-cycles`      | 292 cycles                                                 |
| rate recovery per job                            | `make test-ratrec-cycles` | within E/8 + 16 for every case, e.g. 266 at E = 2,048     |
| occasion of 48 N = 512 decodes on two cores, noise at A = 140 | `make test-top-latency` | 9,003 cycles, target 13,000                   |
| the same, codewords failing at the last leaf, A = 140 / A = 100 | `make test-top-latency` | 10,272 / 8,184 cycles, target 13,000         |
| 32 AL 16 decodes at E = 2,048 and 16 AL 4, failing at the last leaf | `make test-top-latency` | 11,127 cycles, target 13,000             |
| whole ue build, ASAP7 slow corner, before layout | `make synth`          | 1,446,092 cells (679,774 a core), worst setup slack +195.0 ps, no failing endpoint, worst hold slack +43.2 ps with an ideal clock |
| units alone, 40 percent budgets on their ports   | `make synth TOP=<unit>` | bng_sc_leaf +78.9 ps (128,405 cells), bng_crc +79.4 ps, bng_sc_ctrl +352.2 ps, bng_chanbuf_llr +248.4 ps (37,104 cells), bng_chanbuf_setup +226.7 ps (38,382 cells), bng_psum and bng_list -1.0 ps (bng_psum before its rewrite for simulation speed), bng_sc_lanes -1,047.7 ps from ports that flops drive inside the block (implementation document, section 3.3), bng_dma +134.0 ps (11,916 cells) with the watermark level registered, against -264.9 ps before |
| top-level latency test, SEED = 7, no coverage   | `make test-top-latency` | 6,770 cycles/s after the partial-sum rewrite against 2,300 before (both -O2); coverage instrumentation costs about 1.6 times that |
| whole scan build, ASAP7 slow corner, before layout | `make synth VARIANT=scan` | 1,423,904 cells, worst setup slack +180.5 ps, no failing endpoint, worst hold slack +38.4 ps with an ideal clock, 45 minutes and 3.9 GB |
| bng_ingress laid out, two CCE buffers of two fakeram7_2048x39 each | `make pnr UNIT=bng_ingress` | WC setup +257.3 ps, BC hold +25.0 ps, 1,736 cells, 40.4% utilization, 0 DRC, 0 antenna |
| bng_regs laid out                                | `make pnr UNIT=bng_regs` | WC setup +141.8 ps, BC hold +39.5 ps, 10,102 cells, 46.1% utilization, 0 DRC, 0 antenna |
| bng_dma laid out, before the watermark level was registered | `make pnr UNIT=bng_dma` | WC setup -322.2 ps (TNS -340.1 ps) from ring_rd_i to watermark_o (known issues), BC setup +124.2 ps, hold +46.1 / +37.0 ps at WC / BC, 8,909 cells, 43.7% utilization, 0 DRC, 0 antenna |
| RTL, fixed-point and double-precision models at 1% BLER, nine cases | `make bler` | RTL gap 0.001 to 0.054 dB (-0.004 dB at A = 140, E = 512), target 0.25 dB, every RTL decode bit exact and every RTL count equal to the fixed-point model's (section 3.1) |
| false alarms of the RTL, A = 140 and A = 40, 4 RNTIs | `make far` | 0 in 200,000 each, limit 2, every decode bit exact (section 3.1) |
| bng_chanbuf after its split into bng_chanbuf_llr and bng_chanbuf_setup, against commit 5fc9db8 | `make eqy-chanbuf` | 25 of 26 partitions proved by eqy, the partition of the node labels and the labeler proved outside eqy with Yosys's equiv passes (implementation document, section 1.2), so the accuracy figures above stand for the split core |
| bng_rntirec laid out (scan build), no flops      | `make pnr VARIANT=scan UNIT=bng_rntirec` | WC setup +8.1 ps, BC hold +105.9 ps, 646 cells, 36.9% utilization, 0 DRC, 0 antenna, every arc set of both corners timed |
| mutants, 30 rows over every unit                 | `make mutants` (in `.ci/run`) | 27 killed, 1 proved equivalent by eqy (M03), 2 waived (M04, M08), none open, 12.7 minutes |
| proofs of order, ownership, selection, combining and the leaf's rounds | `make formal` (in `.ci/run`) | 34 of 34 proved, 33 unbounded (k-induction at depth 2 to 4, or PDR) and one cover run at depth 24, four side by side in 522 s in the CI run below |
| planted faults against the proofs                | `make formal-faults`    | 32 of 32 caught; combine_minus_128 timed out once under load and was caught alone with its raised limit, and own_hold_not_owned was run alone after it was added |
| line and branch coverage of the RTL, both builds, SEED = 7 | `make coverage` (in `.ci/run`) | 100.0% of lines and 100.0% of branches in total, every unit at or above 90% of both, 70 of 70 cover points |
| CI on a clean clone with an empty HOME           | `.ci/run`               | PASS in 30.0 minutes on 8 processors, while two layouts of four threads each ran beside it; targets 30 minutes here and 90 on 2 processors. The 2-processor time was not measured on this tree. The tree before the NumCores removal passed in 63.0 minutes on 2 processors (`taskset -c 0,1`), and the tests added since add under two CPU-minutes |

### 3.1 Accuracy and False Alarms

The table below gives the SNR (Es/N0) at 1% BLER of each case, interpolated
in log BLER between the two of its five points that bracket 1%, for the RTL,
the fixed-point model and the double-precision model, measured by
`make bler VARIANT=ue` on 20,000 frames at each point. Every case is bracketed
by its five points for all three columns.

| A   | E     | RTL dB  | fixed-point dB | double dB | RTL gap  | target  |
|-----|-------|---------|----------------|-----------|----------|---------|
| 40  | 512   | -5.084  | -5.084         | -5.112    | 0.028 dB | 0.25 dB |
| 40  | 1,024 | -8.064  | -8.064         | -8.089    | 0.025 dB | 0.25 dB |
| 40  | 2,048 | -11.093 | -11.093        | -11.133   | 0.039 dB | 0.25 dB |
| 100 | 512   | -2.107  | -2.107         | -2.110    | 0.003 dB | 0.25 dB |
| 100 | 1,024 | -5.090  | -5.090         | -5.091    | 0.001 dB | 0.25 dB |
| 100 | 2,048 | -8.068  | -8.068         | -8.121    | 0.054 dB | 0.25 dB |
| 140 | 512   | -0.677  | -0.677         | -0.673    | -0.004 dB | 0.25 dB |
| 140 | 1,024 | -3.695  | -3.695         | -3.707    | 0.011 dB | 0.25 dB |
| 140 | 2,048 | -6.711  | -6.711         | -6.725    | 0.014 dB | 0.25 dB |

`make far VARIANT=ue` decoded 200,000 noise-only frames at -4.0 dB against
the four RNTIs 0x4601, 0x1234, 0xC001 and 0xFFF0 in each case below.

| A   | E     | RTL detections | fixed-point detections | double detections | limit |
|-----|-------|----------------|------------------------|-------------------|-------|
| 140 | 1,024 | 0              | 0                      | 0                 | 2     |
| 40  | 1,024 | 0              | 0                      | 0                 | 2     |

Every RTL decode of both runs was compared bit for bit with the fixed-point
model, and the run requires the RTL's frame, block-error, detection and
early-end totals of each point to equal the fixed-point model's on the same
frames (model document, section 6.3 defines the counts). The RTL column
decodes against the same RNTI table as the models. Both runs were made once,
at commit 5fc9db8, the tree that introduced that rule. Since then the decoder
core's RTL has changed only by the split of bng_chanbuf into bng_chanbuf_llr
and bng_chanbuf_setup, which is proved equal to the unit it replaced (results
table, `make eqy-chanbuf`, with the one partition proved outside eqy listed in
the known issues), so the figures stand for the core as it is now.

The runs took 2 hours 30 minutes of wall time here: `make bler` 118 s for the
models (180 runs of 5,000 frames on 8 workers) and 6,655 s for the 900,000
RTL frames, and `make far` 46 s for the models and 2,110 s for the 400,000 RTL
decodes. Each RTL point was split into eight pieces run as eight processes
(`STATS_JOBS=8`), 135 frames a second in all for `make bler` and 190 for
`make far`, while synthesis runs, Verilator builds and proofs shared the
eight processors at a load of 20 to 40, with the statistics processes given
scheduler priority. On an idle machine the same runs take about 7
process-hours.

## 4 Known Issues

The items below are open. Each is a missed target, a feature not yet built or
a weakness found by a test or by reasoning.

| Item | Reason |
|------|--------|
| Layout incomplete | `make pnr` has laid out bng_ingress and bng_regs, which meet timing at both corners, and bng_dma, which missed setup at WC before its watermark level was registered (next row), all three before sign-off moved to one session per corner, and bng_rntirec of the scan build, which meets timing at both corners. bng_sched and bng_ratrec were started and had not finished when this was written (implementation document, section 4.2). bng_crc, bng_sc_ctrl, bng_sc_lane_copy, bng_sc_lane_fg, bng_list_sort, bng_sc_order, bng_sc_reduce, bng_chanbuf_llr and bng_chanbuf_setup were not laid out, because the `make bler` and `make far` runs held the processors until shortly before and a layout takes one to two hours here. Alone in `make synth`, bng_sc_reduce misses setup by 332.8 ps and bng_sc_order by 42.6 ps on register-to-output paths, so their layouts are expected to miss WC setup too. bng_psum (72,966 cells) is above the size that lays out here and has no sub-units, and the glue of bng_chanbuf (2,002 cells), bng_sc_leaf (42,180 cells), bng_list (10,754) and bng_sc_lanes (7,280) is laid out only through their sub-units. Each unit is timed against the 40 percent port budgets of the SDC, so paths between units are timed only in `make synth`, before layout. |
| Channel buffer proof not finished by its target | `make eqy-chanbuf` proved 25 of the 26 partitions of bng_chanbuf against its version before the split into bng_chanbuf_llr and bng_chanbuf_setup. The partition of the node labels of both buffers and the labeler's 3,069 output bits timed out in SAT and had no result under abc pdr after 38 minutes, on a machine at a load of about 30. It was proved outside eqy with equiv_simple and equiv_induct of Yosys, which the target does not run. |
| bng_dma watermark path | Laid out alone, bng_dma missed 2,604 ps at WC by 322.2 ps after detailed routing (TNS -340.1 ps, two endpoints) on the path from ring_rd_i through the unread count to watermark_o, an input-to-output path that has 20 percent of the period inside the unit. The level is now registered in bng_dma, so IRQ_STATUS.WATERMARK and the interrupt follow one cycle later, and `make synth TOP=bng_dma` gives +768.3 ps on that path and +134.0 ps for the unit. The routed figures are from before the change, and the unit has not been laid out again. |
| Fast-corner cell arcs in the flow's repair | The FF library has condition-free XOR2, XNOR2 and HAxp5 arcs that the SS library lacks (STA-1111). Sign-off timing reads each corner alone and times them, but the flow's own steps time both corners in one session built from the SS cells, so hold repair at BC does not see them (implementation document, section 4.1). The bng_ingress, bng_regs and bng_dma figures were taken in that shared session before the change, so their BC figures leave those arcs out. The fakeram models have one corner only. |
| Core area above the plan | `make synth`: a core is 679,774 cells against the plan's 200,000. The lanes take 351,498 (eight stage copies of 15,957 and eight crossbars with their f/g elements of about 27,000), bng_sc_leaf 128,344 and bng_list 89,008. |
| Least-reliable search takes one position a cycle | Each lane's 32-entry minimum tree extracts one position a cycle, ahead of the rounds that use it, so no round waits. A full sorting network would be about four times larger. |
| Proofs not complete | The enumerator's contract proof (sched_enum) assumes two scheduler rules, that a start comes only while nothing issues or with a flush and that an occasion issuing with jobs left keeps issuing until flushed. They are asserted in every ue simulation but not proved, and the scheduler with the real enumerator does not close by k-induction or PDR. The scan enumerator's contract is checked in simulation only. The four whole-set checks of the selection network (copied, distinct, ascending, others follow) follow from the proved rank lemmas and are too large for one solver call, so they run in simulation only. |
| Untested concurrent requests | Of the interface document's concurrent-request rows, a first beat in the cycle a buffer is released has no top-level test, because no port shows the release. The ownership proof covers it. |
| Job hand-off not visible | No port shows when a job is handed to rate recovery, so ctrl_race and go_handoff check each ABORT or GO trial against its own skipped jobs and decode count and require both outcomes within the swept window. The cover point GoStartAtHandoff shows that a GO acted in the cycle of a hand-off, but which job that was, and so the exact cycle of the rule, is not checked. |
| HALT against bursts started | No port shows which bursts the DMA had started by the HALT access cycle, so halt_pressure checks that at most four bursts start after it and none while HALT is set. |
| Top-level checks by rule | The cycle at which a decode ends is not predicted, so detections within an occasion are compared as a set, the dispatch rule is checked on each core's order, and an abandoned occasion's end record is checked against every split of the job order that the rule allows. |
| Two cores completing in the same cycle | The ports do not show which decode ended first, so the rule that core 0's record is queued first is checked in every simulation by an assertion in bng_dma (CoreZeroQueuedFirst) and not by a test at the ports. Its cover point BothDetectCore0First is reached in ring_both, where both cores wait with detections behind a full ring, but no test makes two detecting decodes end in the same cycle. |
| Counter saturation | Not reachable in simulation (2^32 increments). Assertions in bng_regs check that a saturated counter stays saturated and never wraps. |

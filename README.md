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
| `make test`          | table, model, unit, core and top-level tests (ue), or the scan build's top-level tests (`VARIANT=scan`) |
| `make model`         | builds `model/bng_model` and the model library for the testbenches              |
| `make bler`          | accuracy runs, nine cases, five SNR points of 20,000 frames (outside CI)        |
| `make far`           | 200,000 noise-only decodes against four RNTIs (outside CI)                      |
| `make core-cycles`   | cycles per decode of the core at N = 512                                        |
| `make test-top-latency` | occasion latency, four occasions of 48 N = 512 decodes on two cores          |
| `make mutants`       | deliberate one-line faults applied to copies, each against its test             |
| `make formal`        | SymbiYosys proofs of order, ownership and the leaf's rounds                     |
| `make formal-faults` | planted faults that each proof must catch (outside CI)                          |
| `make coverage`      | line, branch and cover-point coverage of every RTL test, both builds (outside CI) |
| `make synth`         | Yosys onto ASAP7 and OpenSTA at the slow corner, the whole ue build (outside CI) |
| `make latency-table` | regenerates `doc/latency.rst` from the model                                    |
| `make tables`        | regenerates `rtl/bng_crc_tables_pkg.sv` from `rtl/gen/gen_crc_tables.py`        |

The model is driven from the command line as, for example,

```
./model/bng_model encode --payload 40 --e 1024 --rnti 0x4601 --snr 1.5 --frames 20000 --seed 3 -o vec.bin
./model/bng_model decode --list 8 --fixed vec.bin
```

CI runs `.ci/run`, which installs py3gpp and ccache and then runs `make lint`,
`make elab`, `make formal`, `make test VARIANT=ue SEED=7`,
`make test VARIANT=scan SEED=7` and `make mutants`. Every Verilator model is
built once, through ccache, while lint, elaboration and the proofs run. The
sub-targets of `make test`, the top-level runs and the core tests then run
side by side, and the mutants run beside them on every core (`nproc`). A
mutant copy takes every C++ file its line leaves unchanged from the cache,
runs its tests one at a time up to the first error, and takes the unmutated
result from `make test` on the same seed. A top-level occasion that writes no
end record within 52,000 cycles of becoming the oldest open one fails its
test. Lint waivers are in `rtl/lint.vlt` and `dv/common/dv.vlt`, each with its
reason.

`make synth` synthesizes the whole ue build onto ASAP7 (RVT, slow corner) and
times it at 2,604 ps, in about an hour here, and `make synth TOP=<module>`
runs one unit. The implementation document gives the set-up, constraints and
results.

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
| units alone, 40 percent budgets on their ports   | `make synth TOP=<unit>` | bng_sc_leaf +78.9 ps (128,405 cells), bng_crc +79.4 ps, bng_sc_ctrl +352.2 ps, bng_psum and bng_list -1.0 ps, bng_sc_lanes -1,047.7 ps from ports that flops drive inside the block (implementation document, section 3.3) |
| RTL against double model at 1% BLER, 2,000 RTL frames a point | `make bler RTL_FRAMES=2000` | -0.060 to 0.086 dB, every decode bit exact (run before the fast leaves, not the full count) |
| RTL false alarms, 20,000 noise decodes at A = 140 and A = 40 | `make far RTL_FAR_FRAMES=20000` | 0 detections, every decode bit exact (run before the fast leaves) |
| mutants, 30 rows over every unit                 | `make mutants` (in `.ci/run`) | 27 killed, 1 proved equivalent by eqy (M03), 2 waived (M04, M08), none open; M37 left the table when its line was removed and M39 was drawn in its place |
| proofs of order, ownership, combining and the leaf's rounds | `make formal` (in `.ci/run`) | 8 of 8 proved (k-induction or PDR, one cover run); the bng_list_sort proof does not finish and is left out |
| planted faults against the proofs                | `make formal-faults`    | 19 of 19 caught                                             |
| line and branch coverage of the RTL, SEED = 7    | `make coverage` steps   | 99.8% of lines, 99.7% of branches, 64 of 65 cover points, on the RTL before the leaf and lane changes |

## 4 Known Issues

The items below are open. Each is a missed target, a feature not yet built or
a weakness found by a test or by reasoning.

| Item | Reason |
|------|--------|
| No layout yet | `make pnr` is not written, so hold, reset recovery, clock skew and wire delay are untimed. `make synth` meets 2,604 ps before layout with +195.0 ps, but clock skew, wire delay and the buffering of nets that fan out across module ports are not in that figure. The scan build is not synthesized. |
| Core area above the plan | `make synth`: a core is 679,774 cells against the plan's 200,000. The lanes take 351,498 (eight stage copies of 15,957 and eight crossbars with their f/g elements of about 27,000), bng_sc_leaf 128,344 and bng_list 89,008. |
| Least-reliable search takes one position a cycle | Each lane's 32-entry minimum tree extracts one position a cycle, ahead of the rounds that use it, so no round waits. A full sorting network would be about four times larger. |
| RTL column of `make bler` and `make far` not rerun with the fast leaves | The full counts take about 3 h and 1 h 20 min here. The figures above are from the plain leaf set; `make test` checks the fast-leaf RTL bit for bit against the model on every decode. |
| Coverage outside CI, one cover point missed | `make coverage` builds its own instrumented models of every testbench, which took about 45 minutes of builds here, so CI does not run it. Its figures were taken before the leaf's fallback was removed and the lanes were split, and were not rerun. DetectionNegativeMargin (a ue detection whose chosen path lies above a flagged path) was never hit, so `make coverage` fails. The margin clamp in bng_crc and the one-core configuration are not reached. |
| Proofs not complete | The bng_list_sort proof (survivors are the L smallest of 2L) does not finish and runs in simulation only. The ownership proof replaces the ue enumerator with a stub bound by its offer contract and does not cover the scan build's hold. |
| Scheduler start corners | No test was seen to reach an ABORT in the cycle a decided start takes effect (cover point CoverAbortAtStart) or a first beat in the deciding cycle (CoverFirstBeatWins) when they were counted; the ownership proof covers the second. |
| HALT under AWREADY back-pressure | ctrl_race checks HALT against bursts with AWREADY high only. Records that the DMA took before HALT and writes later under back-pressure are specified but not tested. |
| Top-level checks by rule | The cycle at which a decode ends is not predicted, so detections within an occasion are compared as a set, the dispatch rule is checked on each core's order, and an abandoned occasion's end record is checked against every split of the job order that the rule allows. |
| Two cores completing in the same cycle | Not visible at the ports, so the rule that core 0's record is queued first is not tested, although the coverage run saw it happen. |
| Counter saturation | Not reachable in simulation (2^32 increments). Assertions in bng_regs check that a saturated counter stays saturated and never wraps. |
| Scan firmware without occasion watchdog | The ue firmware model fails a test when an occasion writes no end record within 52,000 cycles; the scan build's firmware model relies on each test's own waits and the simulation's cycle limit. |
| CI time | `.ci/run` took 19 minutes 27 seconds on a clean clone here, with a synthesis run sharing the machine, against the aim of ten (`make mutants` 13 minutes of it). Coverage is not yet in it. |

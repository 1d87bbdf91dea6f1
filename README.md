# Bingen-SCL

Bingen-SCL release 1.0 is a CRC-aided successive-cancellation list polar
decoder for 5G NR downlink control. It decodes with list size 8, mother codes
up to 512 bits and payloads of 12 to 140 bits plus a 24-bit CRC. For each
monitoring occasion it runs a blind PDCCH search of up to 48 candidates on two
decoder cores and writes every DCI whose CRC matches one of up to four RNTIs to
a result ring in system memory. Soft bits arrive on a 64-bit AXI4-Stream,
firmware programs the block over APB4, and records leave through a 128-bit
AXI4 master. The RTL is SystemVerilog and targets ASAP7 at 384 MHz.

Two builds are selected by `VARIANT`. The ue build matches the CRC against the
RNTI list. The scan build, for network analyzers, searches every CCE start
position at every aggregation level, up to 96 decodes an occasion, recovers
the RNTI from the CRC residue of the best path and reports it when the
path-metric margin reaches a programmable threshold.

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
- Result ring with a registered watermark interrupt, back-pressure into the
  cores, HALT and AXI_IDLE for a safe reset, and saturating counters.
- C reference model with a bit-exact fixed-point decoder, a plain
  double-precision CA-SCL decoder and an occasion model for each build, called
  from the testbenches over DPI. The NR chain is checked against py3gpp.

The specification is in `doc/` and the register header for software is
`sw/bng_regs.h`. The documents are Bingen-SCL Interface (ports, registers,
records and occasion protocol), Bingen-SCL Algorithm (the decoding algorithm,
bit exact), Bingen-SCL Unit Interfaces, Bingen-SCL Decoder Core, Bingen-SCL
Reference Model, Bingen-SCL Decode Cost at N=512, Bingen-SCL Implementation
(synthesis and layout), Bingen-SCL Test Plan and Bingen-SCL Design Review.

## 2 Build and Run

The flow needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
eqy, OpenSTA, the OpenROAD flow with the ASAP7 platform, GNU Make, a C
compiler, ccache and Python 3.11 with py3gpp 0.6.0. Every target runs from the
repository root. `VARIANT` selects the build (`ue`, the default, or `scan`),
`SEED` the seed of the tests (7 by default) and `BUILD` the output folder.
The table below lists the targets. CI runs `.ci/run`, which installs py3gpp
and ccache and runs the targets marked CI (Bingen-SCL Test Plan, section 8).

| Command | CI | Action |
|---------|----|--------|
| `make lint` | CI | Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on bng_top, both builds, then `make lint-top` |
| `make elab` | CI | Yosys elaboration of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test VARIANT=ue SEED=7` | CI | table, model, unit, core and top-level tests, every model built with coverage |
| `make test VARIANT=scan` | CI | the scan build's top-level tests |
| `make test-<name>` | | one sub-target of `make test`, for example `make test-core` or `make test-top` |
| `make test-top-<name>` | | one top-level test, for example `make test-top-latency` |
| `make lint-top` | | Verilator `-Wall` on the top-level testbench files |
| `make coverage` | CI | merges the coverage data of both builds' `make test`, line and branch per unit and every cover point |
| `make formal` | CI | SymbiYosys proofs of order, ownership, the scheduler's rules, both enumerators' contracts, selection, combining, the leaf's rounds, the walk's leaf spacing and the CRC queue's depth |
| `make mutants` | CI | the 33 one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, then the 8 simulation rows of `dv/formal/faults.tsv`, each of which must fail its test on its assertion |
| `make mutants-draw` | | draws mutant rows for a unit that has fewer than its share |
| `make formal-faults` | | planted faults that each proof must catch, and the simulation rows (`FORMAL_FAULTS=sim`) |
| `make eqy-chanbuf` | | eqy proof that bng_chanbuf equals its version at commit `CHANBUF_REF` |
| `make model` | | builds `model/bng_model` and the model library of the testbenches |
| `make bler VARIANT=ue` | | nine accuracy cases, five SNR points of 20,000 frames, RTL, fixed-point and double-precision columns |
| `make far VARIANT=ue` | | 200,000 noise-only decodes against four RNTIs per case, the same three columns |
| `make core-cycles` | | cycles per decode of the core at N = 512 |
| `make core-sweep`, `make core-vectors` | | model jobs of one code, or the frames of a vector file (`VECTORS=<file>`), decoded on the core testbench |
| `make test-ratrec-cycles` | | rate-recovery cycles of every job against E/8 + 16 |
| `make latency-table` | | writes `doc/latency.rst` from the model |
| `make scale-table` | | frame errors of the model at nine quantization scales |
| `make tables` | | writes `rtl/bng_crc_tables_pkg.sv` and `model/bng_tables.c` from their generators |
| `make synth` | | Yosys onto ASAP7 and OpenSTA at the slow corner, the whole build, or one unit with `TOP=<module>` |
| `make gls` | | the ue netlist of `make synth` leaving reset from X in Icarus, then test `single` on it in the top-level testbench in Verilator, with the flops modelled from their Liberty function |
| `make sta TOP=<module>` | | OpenSTA again on the last netlist of `make synth TOP=<module>` |
| `make ports TOP=<module>` | | input-to-output paths of the elaborated module |
| `make pnr UNIT=<module>` | | the OpenROAD flow on one unit, then `make pnr-signoff` |
| `make pnr-signoff UNIT=<module>` | | timing of a finished layout, one session per corner |
| `make pnr-report` | | per-unit and per-corner layout figures |
| `make clean` | | removes `BUILD` |

The model runs from the command line, for example

```
./model/bng_model encode --payload 40 --e 1024 --rnti 0x4601 --snr 1.5 --frames 20000 --seed 3 -o vec.bin
./model/bng_model decode --list 8 --fixed vec.bin
```

`make bler` and `make far` decode the RTL frames on the core testbench and
compare each decode bit for bit with the fixed-point model (Bingen-SCL
Reference Model, section 6.1). The block is too large to lay out whole, so
`make pnr` lays it out unit by unit from one config and SDC (Bingen-SCL
Implementation, section 4).

## 3 Results

The table below gives every target of the requirements, with the required
figure, the figure measured in this tree and the make target that measured
it. The accuracy runs were made at commit 09543f7. The RTL has since changed
only by the type move in bng_pkg, bng_sc_order, bng_crc_paths and bng_sc_leaf,
shown equal to it outside the tree (section 6). The runs and their split are
described in Bingen-SCL Reference Model, section 7.

| Target | Required | Measured | Make target |
|--------|----------|----------|-------------|
| BLER gap, RTL to double precision at 1%, A = 40, E = 512 | at most 0.25 dB | 0.028 dB | `make bler` |
| BLER gap, A = 40, E = 1,024 | at most 0.25 dB | 0.025 dB | `make bler` |
| BLER gap, A = 40, E = 2,048 | at most 0.25 dB | 0.039 dB | `make bler` |
| BLER gap, A = 100, E = 512 | at most 0.25 dB | 0.003 dB | `make bler` |
| BLER gap, A = 100, E = 1,024 | at most 0.25 dB | 0.001 dB | `make bler` |
| BLER gap, A = 100, E = 2,048 | at most 0.25 dB | 0.054 dB | `make bler` |
| BLER gap, A = 140, E = 512 | at most 0.25 dB | -0.004 dB | `make bler` |
| BLER gap, A = 140, E = 1,024 | at most 0.25 dB | 0.011 dB | `make bler` |
| BLER gap, A = 140, E = 2,048 | at most 0.25 dB | 0.014 dB | `make bler` |
| Occasion latency, 48 N = 512 decodes failing CRC, GO to last record | at most 13,000 cycles | 12,981 with 48 distinct AL 16 decodes at E = 2,048 and A = 140, bound by rate recovery, 10,272 (A = 140) and 8,184 (A = 100) failing at the last leaf, 9,003 on noise at A = 140, 11,127 with 32 AL 16 decodes. A figure above 13,000 fails the test | `make test-top-latency` |
| False alarms, ue, A = 140, E = 1,024, four RNTIs | at most 2 in 200,000 | 0 | `make far` |
| False alarms, ue, A = 40, E = 1,024, four RNTIs | at most 2 in 200,000 | 0 | `make far` |
| 384 MHz on ASAP7, whole block before layout, slow corner | no negative slack at 2,604 ps | setup +195.0 ps (ue, 1,454,544 cells) and +180.5 ps (scan, 1,431,660 cells), hold +43.2 ps and +38.4 ps with an ideal clock, both at commit 5659c9f | `make synth` |
| 384 MHz on ASAP7 after layout, WC and BC | every net routed, no DRC, no negative setup or hold slack | met by the ten units laid out, bng_sched (WC setup +209.4 ps, BC hold +24.0 ps), bng_dma (+123.5 ps, +38.4 ps), bng_list_sort (+629.8 ps, +31.5 ps), bng_sc_lane_copy (+16.0 ps, +52.0 ps), bng_sc_ctrl (+210.7 ps, +39.3 ps), bng_sc_order (+538.9 ps, +41.6 ps), bng_crc (+218.3 ps, +32.5 ps), bng_ingress (+254.7 ps, +22.2 ps), bng_regs (+165.0 ps, +40.3 ps) and bng_rntirec (scan). Not met for the block, because bng_ratrec, the leaf, the channel buffer, bng_sc_lane_fg and bng_psum are not laid out (section 6) | `make pnr` |
| Netlist check | one top-level test on the netlist, every control output known after reset from X | every output known from the first falling clock edge after rst_ni falls, on the whole ue netlist of commit 58fb589, before the leaf changes. The top-level test was not run on the whole netlist, which needs about 33 GB in Verilator. Tests single, multi, random, big_e and rm_boundary pass with the netlists of bng_ingress and bng_ratrec in the RTL of the rest (section 6) | `make gls` |
| Coverage, both builds | 90% of lines and branches of every unit, every cover point of the test plan | 100.0% of lines and branches, 70 of 70 cover points | `make coverage` |
| Proofs | every proof passes, a bounded one states its depth | 41 of 41, 37 unbounded and four covers at depth 24 or 32 | `make formal` |
| Mutants | 30 faults, each caught or proved equivalent, at most two waived | 29 caught, 1 proved equivalent (M03), 2 waived (M04, M08) and 1 open (M42) of 33 rows, and the 8 simulation rows of the planted faults each caught by its assertion, in the CI runs of commits 3dc74e8 and 79d2cd3 | `make mutants` |

## 4 Other Measured Figures

The table below gives the other figures measured in this tree.

| Figure | Measured | Make target |
|--------|----------|-------------|
| fixed-point model to double precision at 1% BLER, nine cases | -0.004 to 0.054 dB, the same as the RTL column | `make bler` |
| RTL core against the fixed-point model | bit exact on every decode of every test, and of the 900,000 and 400,000 decodes of the accuracy runs | `make test`, `make bler`, `make far` |
| decode cycles, N = 512, A = 40 / 100 / 140 | 232 / 333 / 420 alone, 421 start to start at A = 140, budget 500 | `make core-cycles` |
| early-terminated noise decode, N = 512, A = 140 | 292 cycles | `make core-cycles` |
| rate recovery per job | within E/8 + 16 for every case, 266 cycles at E = 2,048 | `make test-ratrec-cycles` |
| top-level simulation speed, latency test, built at -O2 without coverage | 6,770 cycles/s | `make test-top-latency` |
| units synthesized alone against 40 percent port budgets | bng_list -1.0 ps and bng_sc_lanes -1,047.7 ps on ports that flops drive inside the block. The other units run alone meet timing, among them bng_sc_reduce with +698.2 ps and bng_sc_order with +937.4 ps, which missed by 332.8 ps and 42.6 ps before their trees ended at flops of their own (Bingen-SCL Implementation, section 3.4) | `make synth TOP=<unit>` |
| bng_ingress laid out, commit d3e01e2 | WC setup +254.7 ps, BC setup +394.9 ps, hold +54.4 / +22.2 ps at WC / BC, 1,759 cells and 4 macros, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_ingress` |
| bng_regs laid out, commit d3e01e2 | WC setup +165.0 ps, BC setup +352.2 ps, hold +51.6 / +40.3 ps at WC / BC, 9,963 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_regs` |
| bng_rntirec laid out (scan build) | WC setup +8.1 ps, BC hold +105.9 ps, 646 cells, 0 DRC, 0 antenna | `make pnr VARIANT=scan UNIT=bng_rntirec` |
| bng_sched laid out, commit 58fb589 | WC setup +209.4 ps, BC setup +376.1 ps, hold +35.9 / +24.0 ps at WC / BC, 29,016 cells, 41.8% utilization, 0 unrouted nets, 0 DRC, 0 antenna, each corner timed in its own session | `make pnr UNIT=bng_sched` |
| bng_dma laid out, commit 3f37a34 | WC setup +123.5 ps, BC setup +339.3 ps, hold +52.0 / +38.4 ps at WC / BC, 9,687 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_dma` |
| bng_list_sort laid out, commit 6323f82 | WC setup +629.8 ps, BC setup +1,061.7 ps, hold +30.3 / +31.5 ps at WC / BC, 11,352 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_list_sort` |
| bng_sc_lane_copy laid out, commit 6323f82 | WC setup +16.0 ps, BC setup +227.2 ps, hold +79.4 / +52.0 ps at WC / BC, 17,071 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_sc_lane_copy` |
| bng_sc_ctrl laid out, commit 0ac3c37 | WC setup +210.7 ps, BC setup +372.1 ps, hold +79.8 / +39.3 ps at WC / BC, 8,382 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_sc_ctrl` |
| bng_sc_order laid out, commit 0ac3c37 | WC setup +538.9 ps, BC setup +1,010.0 ps, hold +41.1 / +41.6 ps at WC / BC, 30,474 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_sc_order` |
| bng_crc laid out, commit 6efee62 | WC setup +218.3 ps, BC setup +902.6 ps, hold +70.5 / +32.5 ps at WC / BC, 32,002 cells, 0 unrouted nets, 0 DRC, 0 antenna | `make pnr UNIT=bng_crc` |
| bng_chanbuf against its version before the split, commit 5fc9db8 | 25 of 26 partitions proved by eqy | `make eqy-chanbuf` |
| planted faults against the proofs | 47 of 47 caught, two run side by side in about ten minutes on a loaded machine. The 8 simulation rows of the same table run in `make mutants` | `make formal-faults` |
| whole ue netlist of commit 58fb589 leaving reset from X in Icarus | compile 266 s and 15.0 GB, simulation 249 s and 5.5 GB | `make gls` |
| CI on a clean clone with an empty HOME | PASS in 21.3 minutes (1,275 s) on 8 processors at commit 79d2cd3, with one layout of four threads beside it, against an aim of 30 minutes. PASS in 55.5 minutes (3,331 s) on 2 processors at commit 3dc74e8, the run held to two of the machine's eight by taskset while `make bler` and `make far` ran on the other six, against a limit of 90 minutes. The later commit adds scan_both_finish (4 s) and a type move in two units | `.ci/run` |

## 5 Cells per Unit

The table below gives the cells of each unit in the whole-block synthesis of
the ue build at commit 5659c9f (`make synth`, Bingen-SCL Implementation, section 3.1). The core
rows split core 0.

| Unit | Cells | Area (um2) |
|------|------:|-----------:|
| bng_ratrec | 39,233 | 5,396 |
| bng_sched | 26,795 | 3,801 |
| bng_dma | 11,917 | 1,744 |
| bng_regs | 6,941 | 954 |
| bng_ingress | 1,194 | 13,577 |
| bng_core, core 0 | 684,189 | 86,311 |
| bng_core, core 1 | 684,256 | 86,305 |
| core 0: bng_sc_lanes | 351,612 | 44,465 |
| core 0: bng_sc_leaf | 128,641 | 15,973 |
| core 0: bng_list | 93,012 | 10,403 |
| core 0: bng_chanbuf | 77,488 | 11,114 |
| core 0: bng_crc | 27,791 | 3,794 |
| core 0: bng_sc_ctrl | 5,639 | 562 |
| whole block | 1,454,544 | 198,092 |

## 6 Known Issues

The items below are open. Each is a missed target, a check not built or a
weakness found by a test or by reasoning.

| Item | Reason |
|------|--------|
| Layout not finished | Layout runs unit by unit (Bingen-SCL Implementation, section 4). bng_sched, bng_dma, bng_list_sort, bng_sc_lane_copy, bng_sc_ctrl, bng_sc_order, bng_crc, bng_ingress, bng_regs and bng_rntirec meet timing at both corners with every net routed and no DRC. bng_ratrec's detailed routing has been stopped three times, for lack of memory or of time, and needs about 4.5 hours alone on a loaded machine with a peak of 14 GB. bng_sc_lane_fg, bng_sc_reduce, bng_chanbuf_llr and bng_chanbuf_setup have not been laid out, because a layout takes one to five hours here and at most two or three fit in memory. bng_psum (72,855 cells) is above the size that lays out here and has no sub-units. Paths between units are timed only in `make synth`. |
| bng_sc_lane_fg alone | The crossbar and f/g elements of a lane have no flop, so laid out alone every path runs from an input to an output with 20 percent of the period, and `make synth TOP=bng_sc_lane_fg` misses by 562.2 ps. A node step must finish in one cycle, so no register can be added. Inside the block the same paths pass with +602.6 ps into the stage copies (`make synth`), so the unit-alone layout will miss WC setup without showing a fault of the block. |
| Fast-corner arcs in the flow's own repair | The FF library has condition-free XOR2, XNOR2 and HAxp5 arcs that the SS library lacks. Sign-off times each corner alone, but the flow's own steps time both corners in one session, so hold repair at BC does not see them. Every sign-off figure in this tree comes from the per-corner sessions (Bingen-SCL Implementation, section 4.1). |
| Top-level test not run on the whole netlist | `make gls` refuses to build the top-level testbench with the whole ue netlist. At the 23 KB per cell that Verilator took on bng_sc_leaf it needs about 33 GB against the machine's 23 GB, and its translation alone would take over two hours. The top-level tests have passed only with the netlists of bng_ingress and bng_ratrec inside the RTL of the rest (Bingen-SCL Test Plan, section 9.3), which is not a pass of the whole block. The reset from X passes on the whole netlist of commit 58fb589. |
| Core area | A core is 684,189 cells against the 200,000 planned, mostly the stage copies and crossbars that lazy copying at 64 elements per lane needs, so the block cannot be laid out whole here. |
| Proofs not complete | No proof joins the scheduler with either enumerator. The two are proved apart, the scheduler's rules under each enumerator's contract and the contract under the rules, and the pair is sound by the argument of Bingen-SCL Test Plan, section 6.3. The ownership proofs assume what the register file, rate recovery, the cores and the stream source guarantee, and the four whole-set checks of the selection network are checked in simulation only (section 6.5). |
| Concurrent forms of the proofs | The properties also run as concurrent assertions in every simulation. ReadKeepsOwned, RankCounted, SaturatingSum and FollowedLeavesInOrder fail on planted faults in simulation (`make mutants`, Bingen-SCL Test Plan, section 6.4), but the concurrent forms of the other properties have not been shown to fail. |
| Untested concurrent request | A first beat in the cycle an occasion releases its buffer has no top-level test, because no port shows that release. The ownership proof covers it. A first beat against a DISCARDn that clears a valid flag is tested in fill_status. |
| Job hand-off not visible | No port shows when a job is handed to rate recovery, so ctrl_race and go_handoff check each ABORT or GO trial against its own skipped jobs and decode count. Cover point GoStartAtHandoff shows that a GO acted in the cycle of a hand-off, but which job that was is not checked. |
| HALT against bursts started | No port shows which bursts the DMA had started by the HALT access cycle, so halt_pressure checks that at most four bursts start after it and none while HALT is set. |
| Top-level checks by rule | The cycle at which a decode ends is not predicted, so detections within an occasion are compared as a set, the dispatch rule is checked on each core's order, and an abandoned occasion's end record is checked against every split of the job order that the rule allows. |
| Two cores completing in one cycle | both_finish (ue) and scan_both_finish (scan) make two detecting decodes end in the same cycle and check the ring order. The case is found from the core result valids inside bng_top, because no port shows it, and each test holds only the payload pairs found to reach it on this RTL, so a change of decode or rate-recovery timing can leave the case unreached, which fails the test. |
| House-style proofs outside the tree | The enums, structs, registered _o outputs and literal widths that the release review found were changed (Bingen-SCL Design Review, section 7), the last of them in bng_sc_order and bng_crc_paths. Each change was proved equal to the earlier logic outside the tree, with Yosys's equiv passes and eqy per unit (bng_sched in both builds with its enumerators and end queue, bng_ratrec with bng_ratrec_code, bng_regs, bng_sc_ctrl, bng_sc_label, bng_list, bng_chanbuf, bng_crc, bng_crc_queue, bng_sc_order, and bng_crc_paths in both builds), which lets the layouts made from the earlier RTL stand. bng_sc_leaf, whose magnitude width now comes from bng_pkg's LLR_MAG_W as bng_sc_order's does, was instead elaborated by Yosys before and after the change, and the two outputs are byte for byte the same. No make target repeats these proofs. |
| Mutant M42 open | M42 changes a check in bng_sched_scan that is redundant in every reachable state, so no test can catch it, and eqy cannot prove a fault equivalent that needs the reachable states. It is reported as open by `make mutants` without failing the run (Bingen-SCL Test Plan, section 7). |
| Counter preset in every top-level build | counter_saturate writes a counter register of bng_regs through a hierarchical reference, so every top-level build carries that write, and Verilator reports the register as written by two processes (MULTIDRIVEN, a warning). The RTL is unchanged, but the compiled model is not the one without the write. |
| CRC queue depth | `make formal` proves that the walk keeps every leaf two cycles further from the previous one than bng_crc_queue requires (crc_walk), and that at the walk's spacing at most 3 of the 6 queue entries are used, by leaves of at most 5 of the 6 bits an entry holds (crc_queue). The queue proof assumes the bound on visits per leaf of the constant interleaver table, which is asserted in every simulation but not proved, and it shows depth and width only, not order or completeness (Bingen-SCL Test Plan, section 6.5). |

# Bingen-SCL

Bingen-SCL is a CRC-aided successive-cancellation list polar decoder for 5G NR
downlink control. It decodes with list size 8, mother codes up to 512 bits and
payloads of 12 to 140 bits plus a 24-bit CRC. For each monitoring occasion it
runs a blind PDCCH search of up to 48 candidates and writes every DCI whose CRC
matches one of up to four RNTIs to a result ring in system memory. Soft bits
arrive on a 64-bit AXI4-Stream, firmware programs the block over APB4, and
records leave through a 128-bit AXI4 master. The RTL is SystemVerilog and
targets ASAP7 at 384 MHz.

Two builds are planned. The ue build matches the CRC against the RNTI list and
is the one that exists today, with one decoder core. The scan build, which
searches every CCE start position and recovers the RNTI from the CRC residue,
has no RTL yet.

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
                   |       results    | bng_chanbuf  |    | (not yet     |
                   +------------------| bng_sc       |    |  built)      |
                                      | bng_list     |    |              |
                                      | bng_crc      |    |              |
                                      +--------------+    +--------------+
```

## 1 Features

- CA-SCL decoding with L = 8, N from 64 to 512, A from 12 to 140, E up to
  2,048, repetition, puncturing and shortening as in TS 38.212.
- Eight path lanes of 64 min-sum f/g elements, 8-bit saturating LLRs, lazy
  path copy through pointer tables, a two-stage selection network with a fixed
  tie rule and 16-bit renormalized metrics.
- Distributed CRC checked as each CRC bit is decided, with sticky path flags,
  RNTI masks, early termination and a signed margin.
- Blind search of 48 candidates with four payload sizes, merging of equal
  decodes, invalid and short-fill detection, GO shadowing with cancellation and
  abandonment, end records in GO order.
- Rate recovery at 8 LLRs per cycle into a double channel buffer, within
  E/8 + 16 cycles per job.
- Result ring with watermark interrupt, back-pressure into the cores, HALT and
  AXI_IDLE for a safe reset.
- C reference model with a bit-exact fixed-point decoder, a double-precision
  decoder, and the NR chain checked against py3gpp.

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

The table below lists the make targets. `VARIANT` selects the build, `SEED`
the random seed of the tests, and `BUILD` the output folder.

| Target               | Action                                                                          |
|----------------------|---------------------------------------------------------------------------------|
| `make lint`          | Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on bng_top            |
| `make elab`          | Yosys elaboration, failing on a latch, loop, undriven or multiply driven net    |
| `make test`          | table, model, unit, core and top-level tests, one log each under `$(BUILD)/test` |
| `make model`         | builds `model/bng_model` and the model library for the testbenches              |
| `make bler`          | accuracy runs, nine cases, five SNR points of 20,000 frames (outside CI)        |
| `make far`           | 200,000 noise-only decodes against four RNTIs (outside CI)                      |
| `make core-cycles`   | cycles per decode of the core at N = 512                                        |
| `make mutants`       | deliberate one-line faults applied to copies, each against its test             |
| `make latency-table` | regenerates `doc/latency.rst` from the model                                    |
| `make tables`        | regenerates `rtl/bng_crc_tables_pkg.sv` from `rtl/gen/gen_crc_tables.py`        |

The model is driven from the command line as, for example,

```
./model/bng_model encode --payload 40 --e 1024 --rnti 0x4601 --snr 1.5 --frames 20000 --seed 3 -o vec.bin
./model/bng_model decode --list 8 --fixed vec.bin
```

CI runs `.ci/run`, which installs py3gpp and then runs `make lint`,
`make test VARIANT=ue SEED=7`, `make elab` and `make mutants`. Lint waivers are in
`rtl/lint.vlt` and `dv/common/dv.vlt`, each with its reason.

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
| fixed-point model to double model at 1% BLER     | `make bler` (model)     | 0.011 to 0.067 dB over the nine cases, target 0.25 dB      |
| false alarms, A = 140 and A = 40, 4 RNTIs        | `make far` (model)      | 0 in 200,000 each, limit 2                                  |
| RTL core against the fixed-point model           | `make test`             | bit exact on every decode of every test                     |
| decode cycles, N = 512, A = 40 / 100 / 140       | `make core-cycles`      | 449 / 785 / 983, budget 500 with fast leaves                |
| rate recovery per job                            | `make test-ratrec-cycles` | within E/8 + 16 for every case, e.g. 266 at E = 2,048     |
| occasion of 48 failing N = 512 decodes, 1 core   | `make test-top-latency` | 31,085 cycles, target 13,000 (missed)                       |
| RTL against double model at 1% BLER, 2,000 RTL frames a point | `make bler RTL_FRAMES=2000` | -0.060 to 0.086 dB, every decode bit exact (estimate, not the full count) |
| RTL false alarms, 20,000 noise decodes at A = 140 and A = 40 | `make far RTL_FAR_FRAMES=20000` | 0 detections, every decode bit exact |
| mutants of the core and front-end units          | `make mutants`          | 25 rows in CI: 20 killed, 3 proved equivalent by eqy, 2 waived |

## 4 Known Issues

The items below are open. Each is a missed target, a feature not yet built or
a weakness found by a test or by reasoning.

| Item | Reason |
|------|--------|
| Occasion latency 31,085 cycles against 13,000 (`make test-top-latency`) | One core, RATE0 and single-bit leaves only, and selection rounds of three cycles. The fast leaves and the second core come next. |
| Decode cycles 983 at N = 512, A = 140, against the budget of 500 (`make core-cycles`) | Fast leaves not built. Selection rounds take three cycles, so even with the fast leaves the estimate is about 600; two-cycle rounds need the next candidates formed in the broadcast cycle. |
| REP, RATE1 and SPC leaves not built | FAST_LEAVES is 0. The model and the core testbench run with either value; the RTL stops at elaboration with 1. DR4 is untested until then. |
| Second core not built | bng_sched, bng_dma and bng_top take NumCores = 2, and the top-level tests pass with two cores, but the ue build ships one. |
| Scan build not built | No bng_rntirec, no scan enumerator, no file list. Its registers are refused with PSLVERR in the ue build. |
| Core area above its budget | Pre-layout estimates: bng_crc about 97,000 cells (32 parallel syndrome columns per slot and a copy of the K map in the result register) and the lanes about 150,000, against a budget of 150,000 for a whole core. |
| Timing not closed | Only pre-layout checks of single units were run: the selection network fits (1,144 ps for its first stage), rate recovery has +0.5 ps after repair, and the walk controller's label lookup shows -180 ps from one unbuffered net. Lanes, leaves and list were not timed, nor the register read mux, the watermark compare, or the scheduler's start path from TVALID into about 1,000 flop enables. No `make synth` or `make pnr` yet. |
| Full RTL counts of `make bler` and `make far` not run | About 2 h 50 min and 1 h 20 min on this machine. Reduced counts were run, see above. The RTL column uses the testbench's RNTI tables, which differ from the model run's extra RNTIs. |
| Coverage and formal runs not in place | They join CI once every unit runs at the top level. |
| Top-level checks by rule | In an abandoned occasion which jobs ran depends on timing, so its end record is checked against consistency rules, and detections within an occasion are compared as a set. |
| bng_ratrec's mutants not in CI | M19 survives `make test-top`: it delays job acceptance by one cycle, which stays within E/8 + 16, and both waivers are used by core rows. It needs a new test or a proof. The two bng_rntirec rows wait for that unit. |
| First rate-recovery job of an occasion | Within E/8 + 16 (266 cycles at E = 2,048), but the K map of the core needs 41 cycles from load start, so short N = 512 jobs can wait a few cycles for it. |
| CI time | About 22 minutes on a clean clone here, 8 for lint, test and elab and 15 for the mutant runs, against the aim of ten minutes. Most of it is Verilator building the top level. |

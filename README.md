# Bingen-SCL

Bingen-SCL is a CRC-aided successive-cancellation list polar decoder for 5G NR
downlink control. It decodes with list size 8, mother codes up to 512 bits and
payloads of 12 to 140 bits plus a 24-bit CRC. For each monitoring occasion it
runs a blind PDCCH search of up to 48 candidates on two decoder cores and
writes every DCI whose CRC matches one of up to four RNTIs to a result ring in
system memory. Soft bits arrive on a 64-bit AXI4-Stream, firmware programs the
block over APB4, and records leave through a 128-bit AXI4 master. The ue build
matches the CRC against the RNTI list. The scan build searches every CCE start
position and recovers the RNTI from the CRC residue. The RTL is SystemVerilog
and targets ASAP7 at 384 MHz.

The block diagram below shows the units and the data passed between them. In
the scan build each core also holds bng_rntirec.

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
                   ^                                     | channel LLRs
                   | status, counters                    | and frozen set
              +----+-----+                     +---------+---------+
 AXI4 <-------| bng_dma  |                     v                   v
 128-bit      +----------+            +--------------+    +--------------+
                   ^                  | core 0       |    | core 1       |
                   |       results    | bng_sc       |    | bng_sc       |
                   +------------------| bng_list     |    | bng_list     |
                   |                  | bng_crc      |    | bng_crc      |
                   |                  +--------------+    +------+-------+
                   +---------------------------------------------+
```

## 1 Build and test

The flow needs Verilator 5.052, slang, Yosys with read_slang, GNU Make and
Python 3.11 with py3gpp 0.6.0. The regression is run from the repository root
with

```
make test VARIANT=ue SEED=7
```

The table below lists the make targets. `VARIANT` selects the build (ue or
scan), `SEED` the random seed of the tests, and `BUILD` the output folder
(build by default).

| Target        | Action                                                                                   |
|---------------|------------------------------------------------------------------------------------------|
| `make lint`   | Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on the file list of each build |
| `make elab`   | Yosys elaboration, failing on a latch, loop, undriven or multiply driven net             |
| `make test`   | every test in `TESTS`, one log each under `$(BUILD)/test`                                |
| `make tables` | regenerates `rtl/bng_crc_tables_pkg.sv` from `rtl/gen/gen_crc_tables.py`                 |
| `make model`  | builds the C reference model in `model/`                                                 |
| `make clean`  | removes `$(BUILD)`                                                                       |

Lint waivers are in `rtl/lint.vlt`, each with its reason. CI runs `.ci/run`,
which installs py3gpp and then runs `make lint`, `make test VARIANT=ue SEED=7`
and `make elab`.

## 2 Status

The table below gives what is in place and checked.

| Item                                     | State                                                                                       |
|------------------------------------------|---------------------------------------------------------------------------------------------|
| reliability sequence, interleaver tables | hand-written in `rtl/bng_tables_pkg.sv`, compared entry by entry with py3gpp by `make test` |
| CRC24C syndrome tables                   | generated, compared with a bit-serial CRC and py3gpp's CRC encoder by `make test`           |
| lint and elaboration                     | run on the packages and wrappers of the ue file list, each module checked as its own top    |
| decoder units, top level, testbench      | not yet written                                                                             |
| scan build                               | no RTL and no file list yet, so lint skips it and elab and test refuse `VARIANT=scan`       |
| reference model                          | not yet in the tree, so `make model` fails                                                  |

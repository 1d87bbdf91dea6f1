.. ============================================================================
.. implementation.rst : synthesis set-up, constraints and timing results
.. ============================================================================

==============================
Bingen-SCL Implementation
==============================

1. Synthesis
============

make synth maps the ue build onto the ASAP7 standard cells with Yosys and
times the netlist with OpenSTA at the slow corner. The RTL is read by the slang
front end with SYNTHESIS and BNG_RAM_MACRO defined, so the assertions are left
out and each CCE store buffer maps onto two fakeram7_2048x39 macros through the
RAM wrapper. Hierarchy is kept down to every module, so the cells of each unit
are counted where they belong and the timing reports name the unit of every
cell. No logic is optimized across module ports.

The whole ue build, bng_top with both cores, is synthesized and timed in one
run. ABC maps one module at a time, so the run time follows the largest
module rather than the size of the block. ``make synth TOP=<module>`` runs one
unit alone with the same script and SDC, which puts the SDC's port budgets on
the unit's own ports.

The table below gives the libraries and the mapping settings.

======================  ======================================================
Setting                 Value
======================  ======================================================
standard cells          asap7sc7p5t RVT, SS corner (0.63 V, 100 C), NLDM
macros                  fakeram7_2048x39, four in the ue build, typical
                        corner only (0.7 V, 25 C) as the platform gives it
flip-flops              mapped by dfflibmap from the SEQ library
logic                   ABC, one restructuring round, delay-driven mapping,
                        buffering, and sizing that stops at 2,604 ps or after
                        two minutes per module
cells not used          fractional drive strengths, scan flops, clock gates
constant drivers        TIEHIx1 and TIELOx1
netlist check           every cell mapped and every net driven, or the run
                        fails
======================  ======================================================

make synth writes the netlist and the reports below into
``$(BUILD)/synth/<variant>/<top>``, so the ue and scan builds are kept apart,
and prints the timing summary and the cells of every instance. ``make sta
TOP=<module>`` times the last netlist of that top again and rewrites the timing
reports.

==================  ==========================================================
File                Content
==================  ==========================================================
<top>.v             mapped netlist
cells.rpt           cells and area of every module and of the whole hierarchy
units.rpt           cells of each instance, as printed by make synth
paths_max.rpt       the twenty worst setup paths, one per endpoint
paths_min.rpt       the twenty worst hold paths, one per endpoint
units_paths.rpt     the worst setup path into each module, where it is
                    below 1,000 ps, with the instances it passes
ports.rpt           each output bus that an input reaches through logic
                    only, its inputs and its worst such path (section 3.6)
drv.rpt             slew and capacitance violations
check.rpt           netlist check
timing.rpt          worst and total negative slack and failing endpoints
yosys.log, sta.log  tool logs
==================  ==========================================================

1.1 Path Lanes
--------------

The eight path lanes are split into one stage copy per lane
(bng_sc_lane_copy) and one operand crossbar with its 64 f/g elements per lane
(bng_sc_lane_fg), so that ABC sees sixteen modules of at most 26,000 generic
cells each. Written as the single module bng_sc_lanes, the lanes were one
network of 290,952 generic cells (623,824 AND nodes after structural hashing).
On that network the choice computation of the mapping script ran for 11
minutes without finishing before it was stopped, and mapping without choices
ended in a segmentation fault of ABC. The split leaves the logic unchanged and
the same script maps all sixteen modules, so no lighter script is needed.
make synth TOP=bng_sc_lanes then finishes in 11 minutes with a peak of 1.2 GB.

1.2 Channel Buffers
-------------------

Written as one module, bng_chanbuf was 77,488 cells, above the 60,000 cells
that a layout can take on the machines used here. It is split along its
stores. bng_chanbuf_llr holds the channel LLRs of both buffers, and
bng_chanbuf_setup holds their frozen masks and node labels together with the
labeler. The job descriptors, buffer states and pointers stay in bng_chanbuf.
Each store keeps its own read multiplexer, so every bit of the decode view
crosses one module port, and neither sub-unit has more than 4,234 port bits.
One sub-unit per buffer would have left the read multiplexer in bng_chanbuf,
with the 15,790 bits of both buffers on its inputs.

make eqy-chanbuf proves bng_chanbuf equal, cycle for cycle at its ports, to
its version at the commit named by CHANBUF_REF. The rtl/ of that commit is
taken from git into the build folder, and eqy matches ports and registers by
name, with the stores and the labeler followed into their sub-units. The
labeler's ports are matched as well, and its 3,069 output bits are bound into
one partition. A failed, undecided or timed-out partition, or a port left
unmatched, fails the target.

The table below gives the run made here against commit
5fc9db84012502fede790019d5d783350d8714cd, whose core sources are the same as
those of the commit the split was made on.

+--------------------------------+------------------------------------------------+
| Partitions                     | Result                                         |
+================================+================================================+
| 25 of 26: every port, the      | proved by SAT induction at depth 2             |
| pointers, states and job       |                                                |
| descriptors, the channel LLRs  |                                                |
| and frozen masks of both       |                                                |
| buffers, and the labeler's     |                                                |
| inputs and done flag           |                                                |
+--------------------------------+------------------------------------------------+
| labels_q.0: the node labels of | not proved by eqy. SAT stopped at its 300 s    |
| both buffers and the labeler's | limit on 3.5 million variables, and abc pdr    |
| 3,069 output bits              | had no result after 38 minutes. Proved outside |
|                                | eqy with Yosys (equiv_make, equiv_simple -seq  |
|                                | 2, equiv_induct -seq 2), all 9,209 equivalence |
|                                | points, in 5 minutes                           |
+--------------------------------+------------------------------------------------+

The run was made with make eqy-chanbuf on a machine at a load of about 30,
where reading, partitioning and the first 15 partitions took the one hour the
target then allowed. The remaining partitions were run from the same work
folder with its strategies.mk. The last partition was taken from eqy's own
partition file and proved with the Yosys passes named in the table, which
make eqy-chanbuf does not run, so the target alone does not complete the
proof. With every partition proved, the two versions are equal. Accuracy
figures measured on the core before the split stand for the core after it
because the two are proved equal.

2. Constraints
==============

One SDC file holds the constraints of the block, and make synth and make pnr
read the same file. Every port except the clock carries separate minimum and
maximum delays. The neighbouring blocks are assumed to launch and capture in
flops on the same clock, with 40 percent of the period spent outside this
block. The table below lists the constraints.

=====================  ====================  ==================================
Constraint             Value                 Applies to
=====================  ====================  ==================================
clock period           2,604 ps (384 MHz)    clk_i, no uncertainty
input delay, maximum   1,042 ps              every input except clk_i
input delay, minimum   50 ps                 every input except clk_i
output delay, maximum  1,042 ps              every output
output delay, minimum  50 ps                 every output
port delay reference   clock pin of the      every port delay
                       first flop by name
input drive            BUFx2_ASAP7_75t_R     every input except clk_i
output load            3.9 fF                every output
false path             from rst_ni           bng_top only, reset synchronizer
false path             to asynchronous pins  every flop, before layout only
=====================  ====================  ==================================

The port delays are measured from the clock pin of one of the design's own
flops. With an ideal clock this is the clock edge. Once the clock tree is
built, the neighbouring blocks, on the same tree, see about the same insertion
delay as this block's flops, so a port path is not charged with the block's
own insertion delay. Measured from the ideal edge instead, bng_ingress had
292 hold violations of up to 301 ps after clock tree synthesis, and hold
repair stopped at the flow's buffer limit. Its finished layout has a clock
insertion delay of 250 ps at WC. Measured from a flop's clock pin, the same unit had 89 hold violations
at that point, and 186 hold buffers repaired them.

The false paths are the only timing exceptions. In bng_top, rst_ni is
asynchronous and reaches only the reset synchronizer. In a unit, rst_ni is the
synchronized reset, launched by a flop, so it keeps its port budgets. Before
layout the synchronized reset is one unbuffered net to every flop, so its
recovery and removal checks would report the missing reset tree and nothing
about the design. make synth times only data pins, and make pnr, which buffers
the reset, sets BNG_RESET_BUFFERED so that the asynchronous pins are timed
from synthesis on. A placed design read by hand sets the SDC variable
reset_buffered to 1.

3. Synthesis Results
====================

3.1 Whole Block
---------------

make synth ran on the ue build of commit 5659c9f in 58 minutes on a loaded
machine, 52 of them in Yosys, with a peak of 3.9 GB. The table below gives the
cells and area of each unit with its submodules. The two cores differ by a few
dozen cells because ABC maps each instance on its own. The remaining 19 cells
are the GO register stage of bng_top and the reset synchronizer, and
bng_ingress holds the four fakeram7_2048x39 macros, which make up nearly all of
its area.

==================  =========  ==========
Unit                Cells      Area (um2)
==================  =========  ==========
bng_ratrec          39,233     5,396
bng_sched           26,795     3,801
bng_dma             11,917     1,744
bng_regs            6,941      954
bng_ingress         1,194      13,577
bng_core, core 0    684,189    86,311
bng_core, core 1    684,256    86,305
whole block         1,454,544  198,092
==================  =========  ==========

A core is well above the 200,000 cells planned for it, and its
bng_crc stays within the 30,000 cells allowed for it. The table below splits
core 0 into its units.

==================  =======  ==========
Unit                Cells    Area (um2)
==================  =======  ==========
bng_sc_lanes        351,612  44,465
bng_sc_leaf         128,641  15,973
bng_list            93,012   10,403
bng_chanbuf         77,488   11,114
bng_crc             27,791   3,794
bng_sc_ctrl         5,639    562
==================  =======  ==========

In bng_sc_lanes each of the eight stage copies takes 15,961 cells (4,080 flops
with their hold multiplexers and the read port) and each of the eight crossbars
with its f/g elements about 27,000. The partial sums (bng_psum) take 72,855 of
the list's cells, and bng_sc_reduce, which holds the RATE0 and REP sums,
59,422 of the leaf's.

Every endpoint meets setup. The worst setup slack is +195.0 ps, the total
negative slack is 0 and the worst hold slack is +43.2 ps with an ideal clock.
The twenty worst setup paths all run from paddr_i into the register file. The
run of commit 58fb589, before the change to bng_sc_reduce, bng_sc_order and
bng_sc_leaf, gave the same slacks with 1,454,167 cells.

3.2 Scan Build
--------------

make synth VARIANT=scan ran on the scan build of commit 5659c9f in 52 minutes
on a loaded machine, 46 of them in Yosys, with a peak of 3.9 GB. That commit
precedes the reset added to three scan-build flops of bng_sched. It gives
1,431,660 cells and 196,022 um2. The scan build replaces the enumerator with
the scan enumerator and adds bng_rntirec to each core, which takes 263 cells.
The rest of the difference to the ue build comes from ABC mapping each
instance on its own. The table below compares the two whole-block runs.

=========================  ===========  ===========
Figure                     ue           scan
=========================  ===========  ===========
cells                      1,454,544    1,431,660
area (um2)                 198,092      196,022
worst setup slack          +195.0 ps    +180.5 ps
total negative slack       0            0
worst hold slack           +43.2 ps     +38.4 ps
=========================  ===========  ===========

Every endpoint meets setup. As in the ue build, the twenty worst setup paths
run from paddr_i into the register file. Apart from the unbuffered reset,
1,920 pins exceed the 320 ps slew limit, at most 641 ps, the worst of them in
bng_sc_leaf. Synthesis inserts no buffers for slew, which the layout flow
repairs (section 4). The scan run before the leaf change had 912
such pins, at most 639 ps.

3.3 Limiting Paths
------------------

The table below gives the worst setup path into each unit where it is below
1,000 ps, from units_paths.rpt of the make synth VARIANT=scan run of section
3.2 (commit 5659c9f, after the change to the leaf). Each row is the worse of
the two cores, and every other unit has more than 1,000 ps. Slack is in
picoseconds.

=========================  ======  ============================================
Endpoint unit              Slack   Path
=========================  ======  ============================================
bng_regs                   +180.5  paddr_i to the register file
bng_sc_order               +224.7  stage register of bng_sc_ctrl through the
                                   crossbar and the f/g elements of lane 0 to
                                   the sort entries
bng_sc_leaf                +273.4  stage register of bng_sc_ctrl through the
                                   crossbar and the f/g elements of lane 0 to
                                   the leaf's registers
bng_top                    +331.4  penable_i through the read data of bng_regs
                                   to prdata_o
bng_sc_lane_copy           +359.7  stage register of bng_sc_ctrl through the
                                   crossbar and the f/g elements to the stage
                                   copy
bng_sc_reduce              +365.6  capture registers through the adder tree to
                                   the accumulators
bng_dma                    +744.1  psel_i through bng_regs to the DMA's
                                   register view
bng_psum                   +755.0  CRC check register of bng_crc_paths through
                                   bng_sc_ctrl and the leaf's write enable to
                                   the partial sums
bng_ingress                +758.5  s_axis_tuser_i to the fill state
bng_crc_table              +781.2  channel buffer through bng_sc_ctrl to the
                                   table walk
bng_sched_endq             +796.7  end-record queue through the scheduler and
                                   the scan enumerator back to the queue
bng_sched                  +902.9  s_axis_tuser_i through bng_ingress to the
                                   occasion start
bng_list_sort              +957.1  sort registers of bng_sc_order through the
                                   leaf's list request to the selection network
=========================  ======  ============================================

Before the leaf change the worst path into bng_sc_leaf ran from the captured
LLRs of bng_sc_reduce through the adder tree to the list request, with
+231.1 ps. The list request now starts at flops of bng_sc_reduce and
bng_sc_order and reaches bng_list_sort with +957.1 ps.

3.4 Units Alone
---------------

A unit synthesized alone with make synth TOP=<unit> sees the SDC's 40 percent
budgets on its own ports, although inside the block most of them are driven
by flops or drive flops. A path from an input to an output then has 20 percent
of the period left. The table below gives the unit runs and, where they fail,
the ports whose budgets overstate the real driver.

=================  =======  ===========  ==========================================
Unit               Cells    Worst slack  Limiting path
=================  =======  ===========  ==========================================
bng_sc_lanes       351,897  -1047.7 ps   step_stage_i through the pointer table,
                                         the crossbar and the f/g elements to
                                         child_llr_o (4,096 endpoints) and to the
                                         stage copies (16,750 endpoints, at worst
                                         -127.0 ps)
bng_sc_leaf        128,107  +70.6 ps     sel_parent_i to leaf_o, with the sums
                                         and the first rank read from registers
                                         of the sub-units; before that 128,405
                                         cells and +78.9 ps on the same path,
                                         and before u = x G was registered per
                                         candidate 122,019 cells and -194.6 ps
                                         from sel_choice_i to leaf_o (234
                                         endpoints)
bng_psum           72,966   +120.8 ps    after its rewrite for simulation speed;
                                         before it 68,359 cells and -1.0 ps from
                                         rd_chunk_i through the read port to rd_o
                                         (4 endpoints)
bng_sc_reduce      59,114   +698.2 ps    capture registers through the adder tree
                                         to the accumulators, which drive zeros_o
                                         and ones_o; before that 59,320 cells and
                                         -332.8 ps through the adder tree to
                                         zeros_o (131 endpoints)
bng_sc_order       26,875   +937.4 ps    sort registers through the minimum tree
                                         to the taken flags; before next_mag_o was
                                         removed 26,992 cells and -42.6 ps to
                                         next_mag_o (22 endpoints)
bng_list           88,339   -1.0 ps      psum_rd_chunk_i through the partial-sum
                                         read port, 4 endpoints
bng_crc            27,868   +79.4 ps
bng_dma            11,916   +134.0 ps    ring_rd_i to ring_full_o; before the
                                         watermark level was registered 11,895
                                         cells and -264.9 ps from ring_rd_i
                                         through the unread count to watermark_o
bng_sc_ctrl        5,653    +352.2 ps    flag_valid_i to step_valid_o
bng_list_sort      9,677    +997.7 ps
bng_chanbuf        77,488   +998.5 ps    decode pointer through the read
                                         multiplexer of bng_chanbuf_setup to
                                         dec_labels_o, +1152.1 ps before the
                                         split of section 1.2
bng_chanbuf_llr    37,104   +248.4 ps    dec_buf_i through the read multiplexer
                                         to dec_llr_o
bng_chanbuf_setup  38,382   +226.7 ps    dec_buf_i through the read multiplexer
                                         to dec_frozen_o
=================  =======  ===========  ==========================================

The bng_psum row comes from a later tree than the others except the channel
buffer rows, and the bng_sc_leaf, bng_sc_reduce and bng_sc_order rows from a
later one still. In the block, step_stage_i and rd_chunk_i come from
registers of bng_sc_ctrl, sel_choice_i from the output register of
bng_list_sort, and child_llr_o and rd_o lead to flops of the stage copies and
the leaf processors.
dec_buf_i of both channel buffer sub-units is the decode pointer register of
bng_chanbuf.
The same paths pass in the whole-block runs of sections 3.1 and 3.2. The walk
controller's label lookup passes alone with a full input budget on labels_i.

bng_sc_reduce and bng_sc_order used to miss alone on paths from a register
through their trees to an output, which the SDC gives 60 percent of the
period. Inside the block both outputs fed the leaf's list request, which
passed with +231.1 ps (section 3.3). The trees now end at flops of their own
units. zeros_o and ones_o are the accumulator registers of bng_sc_reduce, and
bng_sc_order no longer has next_mag_o, the magnitude that its minimum tree
takes out in the current cycle. For a sum and for the first round of a flip
leaf, bng_sc_leaf loads only the operation into its request register, in the
cycle in which the accumulators or the rank registers of bng_sc_order are
loaded, and reads the deltas from those registers while the request is offered
(Bingen-SCL Decoder Core, section 4). bng_list takes such a request in the
cycle it is first offered, so no cycle is added. make core-cycles gives 421
cycles start to start at N = 512 and A = 140, and make test-top-latency gives
the same occasion figures as before the change. The active lanes of a first round are registered with it, so the
change adds no path from an input to an output of bng_sc_leaf.

In bng_dma the ring pointers wrap when the incremented index equals
RING_SIZE. With the equivalent test of the index against RING_SIZE - 1, ABC
shared the borrow chain of RING_SIZE - 1 with the RING_SIZE = 0 term of
ring_full_o, and the unit alone missed by 23.0 ps from ring_size_i to
ring_full_o once the watermark level was registered.

3.5 Failing Paths
-----------------

The table below lists the failing path groups of earlier runs and what was
done about each. The first four were found in a run of the front end with the
cores as black boxes. The last column gives the slack after the fix in the
make synth run of section 3.1.

+------------------------------------+-----------+----------+--------------------------+
| Path                               | Before    | After    | Fix                      |
+====================================+===========+==========+==========================+
| paddr_i through the GO and ABORT   | -426.6 ps | passes   | go, abort and discard    |
| decode, scheduler start and stop,  |           |          | registered in bng_top    |
| to the end-record queue            |           |          | between bng_regs and     |
|                                    |           |          | bng_sched                |
+------------------------------------+-----------+----------+--------------------------+
| paddr_i through the GO decode to   | -79.3 ps  | passes   | same register stage      |
| the pending shadow enables         |           |          |                          |
+------------------------------------+-----------+----------+--------------------------+
| s_axis_tvalid_i through            | -75.2 ps  | passes   | fill_start_o built as a  |
| fill_start_o, the scheduler start  |           |          | short cone of its own in |
| and stop, to the end-record queue  |           |          | bng_ingress              |
+------------------------------------+-----------+----------+--------------------------+
| paddr_i through the read decode    | -307.2 ps | passes   | decode, checks and read  |
| and mux to prdata_o                |           |          | data registered in the   |
|                                    |           |          | APB setup phase          |
+------------------------------------+-----------+----------+--------------------------+
| s_axis_tuser_i through the         | -36.8 ps  | passes   | occasion start decided a |
| occasion start and stop to the     |           |          | cycle ahead and taken    |
| end-record queue                   |           |          | from a register in       |
|                                    |           |          | bng_sched                |
+------------------------------------+-----------+----------+--------------------------+

The GO register stage makes GO, ABORT and DISCARD take effect one cycle after
the APB access. The shadow copy still holds the configuration of the GO
write, because the live registers can change at the earliest in the access
phase of the next APB transfer, two cycles later.

The s_axis_tuser_i path failed by 36.8 ps with the cores as black boxes, and
passed by only 56.0 ps in an earlier whole-block run. The
scheduler now decides an occasion start one cycle before it takes effect and
takes it from a register, so the stream input reaches only the registers that
the decision sets. A first beat accepted in the deciding cycle still wins over
the start, and the buffer is owned from the next cycle. The first job and the
records of an occasion come one cycle later, and STATUS is unchanged. With
the cores as black boxes (make synth TOP=bng_top with the core boxed, a run
made before the whole-block flow replaced it) the front end then met timing
with +192.9 ps, the worst path into the scheduler had +782.5 ps and the
worst path from s_axis_tuser_i, to s_axis_tready_o, +348.4 ps. In the
whole-block run of section 3.1 none of these is among the twenty worst.

3.6 Input-to-Output Paths
-------------------------

A path from an input port of a unit to one of its output ports passes no flop
inside the unit, so its cycle is shared with the units on both sides. Every
such path of every unit is given below, with the reason it is not registered.

``make synth TOP=<unit>`` writes the paths of the unit into ports.rpt, and
``make sta TOP=<unit>`` writes it again from the last netlist. Each output bus
is traced back through the netlist to the input buses that reach it, and the
worst of those paths is timed with the SDC's port budgets, which leave 520.8 ps
inside the unit. ``make ports TOP=<module>`` finds the same pairs in the
elaborated RTL with Yosys, tracing each output back through every cell except
flops and latches. It was used for bng_top, bng_core and bng_sc, which are too
large to synthesize alone here, in both builds. On every unit synthesized alone
the two lists agree, except that make ports also finds go_full_i, axi_idle_i
and dma_idle_i to prdata_o in bng_regs, which synthesis removes as logically
redundant. bng_core, bng_crc, bng_ratrec, bng_chanbuf, bng_list_sort,
bng_sc_order, bng_sc_reduce, bng_ratrec_combine, bng_ratrec_frozen, bng_fifo,
bng_ram_sp and bng_reset_sync have no such path.

The table below lists the paths by unit, and the Method column names the target
that found them. In the Slack column, alone is the worst slack of the outputs
in ports.rpt. Parent is the worst setup slack of the enclosing unit's own make
synth run, which every path inside that unit meets. Block is the slack of the
same path in the scan-build run of section 3.3, and front end that of the
front-end run of section 3.5. The other paths were not timed on their own in a
whole-block run. The whole ue build meets every path with at least +195.0 ps
(section 3.1). A unit without flops, or one whose inputs come from registers of
its parent, has far less than its real budget when it is synthesized alone, so
its alone figure can be negative. Slack is in picoseconds.

=================  ==================  ===================  ==========================  =============  ======
Unit               Inputs              Outputs              Reason                      Slack          Method
=================  ==================  ===================  ==========================  =============  ======
bng_top            psel_i, penable_i,  prdata_o, pslverr_o  through bng_regs, as below  block +331.4   ports
                   pwrite_i                                                             to prdata_o
bng_top            s_axis_tuser_i      s_axis_tready_o      through bng_ingress, as     front end      ports
                                                            below                       +348.4
bng_ingress        s_axis_tuser_i,     s_axis_tready_o      a first beat is held while  alone +345.5   synth
                   owned_i                                  its own buffer is owned or
                                                            valid, as the interface
                                                            specification gives
bng_ingress        s_axis_tvalid_i,    fill_start_o         bng_sched must see a first  alone +235.4   synth
                   s_axis_tuser_i,                          beat in the cycle it is
                   owned_i                                  accepted, because the beat
                                                            wins over an occasion
                                                            start decided in that
                                                            cycle (section 3.5)
bng_regs           psel_i, penable_i,  go_o, abort_o,       a write takes effect at     alone +143.0   synth
                   pwrite_i,           discard_o,           the edge that completes     block +791.7
                   pwdata_i,           go_buffer_o,         it, so its strobes are      to
                   go_full_i,          go_reuse_o,          decoded in the access       ring_reset_o
                   axi_idle_i,         ring_reset_o         phase. bng_top registers
                   dma_idle_i                               GO, ABORT and DISCARD
bng_regs           psel_i, penable_i,  pslverr_o            a refused GO or ring write  alone +290.1   synth
                   pwrite_i,                                is decided on the state of
                   go_full_i,                               the cycle it would take
                   axi_idle_i,                              effect in
                   dma_idle_i
bng_regs           psel_i, penable_i,  prdata_o             not needed, see below       alone +300.5   synth
                   pwrite_i                                                             block +331.4
bng_dma            ring_rd_i,          ring_full_o          not needed, see below       alone +134.0   synth
                   ring_size_i
bng_dma            result_valid_i,     result_ready_o,      arbitration of the result   alone +230.4   synth
                   result_i,           end_ready_o          handshakes. A result
                   end_valid_i                              without a detection needs
                                                            no FIFO slot
bng_dma_format     result_i, end_i,    record_o             record layout on the write  alone +211.4   synth
                   is_end_i, core_i                         data of the record FIFO
bng_sched          go_i, abort_i,      valid_clear_o        a start consumes its        alone +247.2   synth
                   discard_i,                               buffer's valid flag at the
                   valid_i,                                 edge that starts it, and a
                   filling_i,                               first beat in that cycle
                   fill_start_i                             wins over the start.
                                                            STATUS shows the buffer
                                                            owned and no longer valid
                                                            from the same edge
bng_sched_endq     end_ready_i         emit_o,              the queue pops in the       alone +282.8   synth
                                       emit_cancelled_o,    cycle bng_dma takes the     parent +247.2
                                       emit_skipped_jobs_o  end record
bng_sched_enum     job_ready_i,        offer_o              the next job is offered in  alone +248.6   synth
                   flush_i                                  the cycle rate recovery     parent +247.2
                                                            takes the last one
bng_sched_scan     job_ready_i,        offer_o              as bng_sched_enum (scan     alone +126.8   synth
                   flush_i, issue_i,                        build)
                   start_i
bng_ratrec_code    setup_take_i        job_ready_o          the job slot is refilled    alone +299.4   synth
                                                            in the cycle its set-up is  parent +913.2
                                                            taken. A registered ready
                                                            costs a cycle per job
bng_ratrec_deint   enable_i,           pick_o, pick_last_o  the next word is picked in  alone -491.2   synth
                   last_enable_i,                           the cycle it is enabled.    parent +913.2
                   n_log2_i                                 n_log2_i is a register of
                                                            bng_ratrec
bng_ratrec_deint   words_i, n_log2_i,  data_o               read port of the combining  alone -276.2   synth
                   zero_below_i,                            buffer, whose flops are in  parent +913.2
                   max_from_i                               bng_ratrec_combine, into
                                                            the channel buffer
bng_sc             flag_valid_i,       psum_we_o,           through bng_sc_ctrl and     block +755.0   ports
                   all_flagged_i,      psum_x_o,            bng_sc_leaf, as below       into bng_psum
                   list_req_ready_i,   psum_level_o,
                   sel_valid_i, sel_i  psum_leaf_log_o
bng_sc             sel_valid_i, sel_i  leaf_valid_o,        through bng_sc_leaf, as     not timed      ports
                                       leaf_o               below
bng_sc             dec_ready_i         dec_start_o          through bng_sc_ctrl, as     not timed      ports
                                                            below
bng_sc_ctrl        flag_valid_i,       step_valid_o,        the CRC answer and the      alone +352.2   synth
                   all_flagged_i,      leaf_stop_o          leaf's ready stop the next  block +755.0
                   leaf_ready_i                             step in the cycle they      into bng_psum
                                                            arrive. A registered stop
                                                            issues steps late or one
                                                            too many
bng_sc_ctrl        dec_ready_i         dec_start_o          a decode starts in the      alone +389.2   synth
                                                            cycle its channel buffer
                                                            is ready
bng_sc_lanes       step_stage_i,       child_llr_o          a node step takes one       alone -1047.7  synth
                   step_chunk_i,                            cycle from the step         block +224.7
                   step_root_i,                             registers of bng_sc_ctrl    into
                   step_right_i,                            through the stage read,     bng_sc_order,
                   n_log2_i,                                the crossbar and the f/g    +359.7 into
                   chan_llr_i, beta_i                       elements into the stage     the stage
                                                            copies and the leaf         copies
bng_sc_lane_copy   step_stage_i,       read_a_o, read_b_o   read port of the stage      alone +118.3   synth
                   step_chunk_i                             copy, the first part of     block +224.7
                                                            the node step               into
                                                                                        bng_sc_order
bng_sc_lane_fg     every input         child_llr_o          no flops, the crossbar and  alone -562.2   synth
                                                            f/g elements of the node    block +224.7
                                                            step                        into
                                                                                        bng_sc_order
bng_sc_leaf        sel_valid_i,        leaf_o,              a selection broadcast       alone +70.6    synth
                   sel_parent_i,       leaf_valid_o,        reaches the partial sums    block +755.0
                   sel_choice_i,       leaf_done_o,         and bng_crc in its own      from
                   step_valid_i,       psum_we_o,           cycle, as the decoder core  step_valid_i
                   step_leaf_i,        psum_x_o,            specifies, and a rate-0     to psum_we_o
                   step_kind_i,        psum_level_o,        leaf writes its zeros with
                   step_last_i,        psum_leaf_log_o      its last step
                   step_stage_i,
                   leaf_level_i,
                   leaf_final_i
bng_sc_leaf        list_req_ready_i,   leaf_ready_o         a leaf starts in the cycle  alone +401.8   synth
                   step_kind_i                              its request register frees
bng_list           list_req_i          list_req_ready_o     a chained request is taken  alone +392.1   synth
                                                            in the broadcast cycle, so
                                                            that rounds issue every
                                                            second cycle
bng_list           psum_rd_stage_i,    psum_rd_o            read port of bng_psum, as   alone +138.3   synth
                   psum_rd_chunk_i                          below
bng_psum           rd_stage_i,         rd_o                 read port of the partial    alone +171.5   synth
                   rd_chunk_i                               sums into the g elements    parent +138.4
bng_crc_queue      leaf_valid_i,       visit_o, first_o,    a leaf that finds the       alone +194.4   synth
                   leaf_count_i,       idle_o, count_o,     queue empty is checked in   parent +79.4
                   leaf_u_i,           u_o, parent_o,       the cycle it arrives, so
                   sel_valid_i,        active_o             the walk waits less for
                   sel_parent_i,                            the CRC answer
                   sel_active_i
bng_crc_table      visit_i, count_i    take_o, taken_o      lanes of the leaf being     alone +168.5   synth
                                                            checked, one stage with     parent +79.4
                                                            bng_crc_queue
bng_crc_paths      chosen_i            chosen_row_o,        read port of the per-path   alone +204.1   synth
                                       chosen_mask_o        rows at the final choice    parent +79.4
bng_sc_label       frozen_i, n_log2_i  labels_o             node labels between flops   alone +67.8    synth
                                                            of bng_chanbuf_setup        parent +226.7
bng_chanbuf_llr    dec_buf_i           dec_llr_o            decode view of the buffer   alone +248.5   synth
                                                            named by the decode         parent +998.5
                                                            pointer register of
                                                            bng_chanbuf
bng_chanbuf_setup  dec_buf_i           dec_frozen_o,        the same for the frozen     alone +226.7   synth
                                       dec_labels_o         masks and node labels       parent +998.5
bng_rntirec        result_i,           result_o,            margin filter on the        alone +43.7    synth
                   residue_i,          result_valid_o,      registered core result,
                   result_valid_i,     result_ready_o       with valid and ready
                   result_ready_i                           passed through (scan
                                                            build)
=================  ==================  ===================  ==========================  =============  ======

Two of the paths are not needed. ring_full_o of bng_dma can be registered,
which delays STATUS.RING_FULL by one cycle. prdata_o of bng_regs is the read
data register gated by the access, and driving it from the register directly
removes the path from psel_i, penable_i and pwrite_i to prdata_o of bng_top.
Neither is applied here, because each changes what the ports show in some
cycle. watermark_o of bng_dma was a third such path, with -264.9 ps alone, and
is now taken from a register, so IRQ_STATUS.WATERMARK follows the unread count
one cycle later (Bingen-SCL Interface, section 3.1).

4. Layout
=========

``make pnr UNIT=<module>`` lays out one unit of the ue build with the stock
OpenROAD flow scripts on the ASAP7 platform as installed, from syn/config.mk
and the SDC of section 2. The block is far too large to lay out whole on the
machines used here, so the units of up to about 60,000 cells are laid out
alone, and a larger unit through its sub-units. The flow runs from synthesis
to the final report and writes into ``$(BUILD)/pnr/<unit>``, with the tool
log in flow.log. ``make pnr-report`` prints the figures of every unit with
syn/pnr_report, and fails when a report, a section of it or a line in it is
missing or cannot be read.

The table below gives the settings of syn/config.mk. The rest are the flow's
and the platform's defaults.

==========================  ==================================================
Setting                     Value
==========================  ==================================================
front end                   slang, with SYNTHESIS and BNG_RAM_MACRO defined
synthesis                   flattened, ABC at the SDC's 2,604 ps, no platform
                            adder mapping, as in make synth
corners                     WC and BC, the flow's graph built from the WC
                            cells, sign-off one corner per session (section
                            4.1)
floorplan                   40 percent core utilization, aspect ratio 1,
                            and less for the units with the most ports
placement density           the placer's lower bound plus 0.2
pins                        M4 and M6 horizontal, M5 and M7 vertical, two
                            tracks apart, one for the units below
macros                      fakeram7_2048x39 in bng_ingress, 2 um halo
reset                       BNG_RESET_BUFFERED, recovery and removal timed
sign-off timing             syn/pnr_corners.tcl, one session per corner
processors                  NUM_CORES=3
==========================  ==================================================

A unit alone has many more ports than its area gives room for. bng_sc_ctrl
has 3,112 port bits and, at 40 percent utilization, a die perimeter with
1,652 pin places at the flow's default of M4 and M5 two tracks apart, so the
pins use every track of two layer pairs. At that density, 19 pins per micron
of perimeter, the detailed router still had seven violations in bng_sc_ctrl
after eight iterations. The units in the table below therefore get a lower
utilization, chosen for about ten pins per micron, and keep their pins one
track apart. Every other unit has its pins two tracks apart, because at one
track the router left two M5 spacing violations between clk_i and its
neighbouring pins in bng_dma (section 4.2).

================  ==========  ===========  ===========
Unit              Port bits   Area (um2)   Utilization
================  ==========  ===========  ===========
bng_sc_ctrl       3,112       559          10 percent
bng_sc_lane_fg    9,800       2,857        5 percent
bng_sc_order      5,196       3,495        20 percent
================  ==========  ===========  ===========

The port bits and areas are those of the make synth VARIANT=scan run.
bng_chanbuf_llr and bng_chanbuf_setup have 4,234 and 4,105 port bits and,
in make synth TOP=<unit>, 5,504 and 5,315 um2, about nine pins per micron at
40 percent utilization, so they keep the default.

The detailed routing step of the flow stops with an error when a net is left
unrouted. The sign-off session counts the unrouted nets again on the final
database, as the signal nets of two or more pins that have no wire, and make
pnr-report prints the count and fails when the summary does not give it.

The flow's final report extracts the parasitics with OpenRCX into
6_final.spef. make pnr then runs make pnr-signoff, which times the routed
unit once per corner with propagated clocks (section 4.1) and writes the files
below into ``reports/asap7/<unit>/base``. make pnr-signoff can be run again
on a finished layout.

=========================  =====================================================
File                       Content
=========================  =====================================================
6_corner_<corner>.rpt      clock mode, count of arc sets not timed, signal
                           nets and unrouted nets, worst and total setup and
                           hold slack
6_arcs_<corner>.rpt        arc sets, instances and arc sets not timed for
                           every cell used
6_paths_max_<corner>.rpt   the five worst setup paths, one per endpoint
6_paths_min_<corner>.rpt   the five worst hold paths, one per endpoint
5_route_drc.rpt            the detailed router's violations
drt_antennas.log           antenna check after detailed routing
=========================  =====================================================

4.1 Library Set-up
------------------

Both corners use the platform's RVT NLDM libraries, as listed in the table
below. The fakeram models have one corner only.

======  ==========================================  =====================
Corner  Libraries                                   Characterized at
======  ==========================================  =====================
WC      AO, INVBUF, OA, SEQ and SIMPLE, SS          0.63 V, 100 C
BC      AO, INVBUF, OA, SEQ and SIMPLE, FF          0.77 V, 0 C
both    fakeram7_2048x39 (bng_ingress only)         0.7 V, 25 C
======  ==========================================  =====================

The SIMPLE FF file of the platform holds a later characterization than the
other files. Its library is named asap7sc7p5t_SIMPLE_RVT_FF_nldm_250407,
although the file carries the 211120 date of the others. For seven cells it
has one arc set per input that the SS library lacks: a condition-free,
non-unate arc beside the two arcs conditioned on the other input. The table
below lists them. The platform excludes the fractional drive strengths, so
only XOR2x1, XOR2x2, XNOR2x1 and XNOR2x2 can appear in a layout.

==============================  ========================
Cell                            Arc sets at FF only
==============================  ========================
XOR2xp5, XOR2x1, XOR2x2         A to Y, B to Y
XNOR2xp5, XNOR2x1, XNOR2x2      A to Y, B to Y
HAxp5                           A to SN, B to SN
==============================  ========================

OpenSTA builds the timing graph of a session with several corners from the
cells of the library read first, WC in the flow, and maps each arc set to the
same arc set of the other corners. The condition-free FF arcs have nothing to
map from, so they are not edges of the graph, and OpenSTA reports each of
them (STA-1111) whenever the libraries are read. The conditioned arcs are
timed at BC with the FF tables. The condition-free FF arcs are not timed at
BC at all, for setup or hold. Each of their delay tables equals that of one
of the two conditioned arcs, and applies it to both input edges, so timing
at BC without them can be optimistic, for setup as for hold.

Reading the FF libraries first does not help. The condition-free arcs are
then edges of the graph, and at WC, where the SS library has no such arc,
OpenSTA times them with the FF tables and gives no warning.

Sign-off timing therefore runs in one OpenROAD session per corner, each with
only that corner's libraries, the routed database, the flow's final SDC and
the extracted parasitics. Every arc set of the corner's libraries is then an
edge of the graph and is timed with that corner's tables. syn/pnr_corners.tcl
checks this on every instance, whose timing edges must equal the arc sets of
its cell, and writes the number of arc sets not timed into the corner's
summary. make pnr-report fails on any count other than zero, and make
pnr-signoff fails when a corner's session does not write its summary or its
log holds a library mapping warning (STA-705, STA-1110 or STA-1111).

make pnr VARIANT=scan UNIT=bng_rntirec lays out the residue recovery of the
scan build, 646 cells without a flop, among them 19 XOR2x2 and 6 XNOR2x2. Its
6_arcs_BC.rpt gives six arc sets for each of the two cells, every one timed,
against four at WC. In an OpenROAD session that reads both corners together,
as the flow does, the same routed unit has four timing edges per instance of
these cells, so 50 arc sets are not timed at BC, and the worst BC setup slack
is +251.8 ps against +237.9 ps in the BC session of its own. The worst hold
slack is +105.9 ps in both.

The WC graph is the same in both kinds of session. make pnr UNIT=bng_fifo
(231 cells, the FIFO wrapper at its default size) gives +1,192.3 ps setup and
+30.9 ps hold at WC in the sign-off session, the same as the flow's own worst
slacks over both corners, which for this unit are those of WC.

The flow's own steps, from placement to the final report, still run in one
session with both corners. Their hold repair at BC sees the conditioned arcs
only, so a hold violation that needs the condition-free arcs to show is
reported by the sign-off figures of section 4.2 and is not repaired by the
flow.

4.2 Results
-----------

The table below gives the figures printed by make pnr-report for the units
laid out so far. Cells are the standard cells without the tap cells, area in
um2 includes the macros, and utilization is that of the core in percent.
Setup and hold are the worst slack in picoseconds with the extracted
parasitics and a propagated clock, and TNS the total negative setup slack.
Open counts the unrouted signal nets, and DRC and antenna (Ant.) count the
violations after detailed routing.
================  ======  ======  ======  ====  ========  ====  ======  ====  ====  ====
Unit              Corner  Cells   Area    Util  Setup     TNS   Hold    Open  DRC   Ant.
================  ======  ======  ======  ====  ========  ====  ======  ====  ====  ====
bng_ingress       WC      1,759   13,836  40.4  +254.7    0     +54.4   0     0     0
bng_ingress       BC      1,759   13,836  40.4  +394.9    0     +22.2   0     0     0
bng_regs          WC      9,963   1,201   46.0  +165.0    0     +51.6   0     0     0
bng_regs          BC      9,963   1,201   46.0  +352.2    0     +40.3   0     0     0
bng_dma           WC      9,687   1,294   43.8  +123.5    0     +52.0   0     0     0
bng_dma           BC      9,687   1,294   43.8  +339.3    0     +38.4   0     0     0
bng_rntirec       WC      646     61      36.9  +8.1      0     +112.3  0     0     0
bng_rntirec       BC      646     61      36.9  +237.9    0     +105.9  0     0     0
bng_sched         WC      29,016  3,962   41.8  +209.4    0     +35.9   0     0     0
bng_sched         BC      29,016  3,962   41.8  +376.1    0     +24.0   0     0     0
bng_list_sort     WC      11,352  1,446   41.2  +629.8    0     +30.3   0     0     0
bng_list_sort     BC      11,352  1,446   41.2  +1,061.7  0     +31.5   0     0     0
bng_sc_lane_copy  WC      17,071  2,859   43.3  +16.0     0     +79.4   0     0     0
bng_sc_lane_copy  BC      17,071  2,859   43.3  +227.2    0     +52.0   0     0     0
bng_sc_ctrl       WC      8,382   838     13.7  +210.7    0     +79.8   0     0     0
bng_sc_ctrl       BC      8,382   838     13.7  +372.1    0     +39.3   0     0     0
bng_sc_order      WC      30,474  4,030   22.2  +538.9    0     +41.1   0     0     0
bng_sc_order      BC      30,474  4,030   22.2  +1,010.0  0     +41.6   0     0     0
bng_crc           WC      32,002  4,231   40.8  +218.3    0     +70.5   0     0     0
bng_crc           BC      32,002  4,231   40.8  +902.6    0     +32.5   0     0     0
================  ======  ======  ======  ====  ========  ====  ======  ====  ====  ====

The bng_sched rows come from make pnr UNIT=bng_sched on commit 58fb589, with
its sign-off run again by the make pnr-signoff of this tree. The RTL of
bng_sched has changed since by the reset of three flops of the scan build and
by renamed types and registers, and its logic was proved unchanged with
Yosys's equiv passes and eqy. The bng_dma rows come from make pnr
UNIT=bng_dma on commit 3f37a34, the bng_list_sort and bng_sc_lane_copy rows
from make pnr on commit 6323f82, and the bng_ingress and bng_regs rows from
make pnr on commit d3e01e2, each with the RTL of that unit as in this tree.
Since commit 3f37a34 the package has only gained types and named widths of
the same values, as bng_dma's end_info_t, whose field widths are now named. The bng_rntirec rows come from a layout of commit e39bd81,
whose sign-off was run again with the make pnr-signoff of this tree and gave
the same slacks and no unrouted net. The flow's routing step stops on an
unrouted net, so no layout finished with one. bng_rntirec is a unit of the
scan build, laid out with make pnr VARIANT=scan.

An earlier layout of bng_dma missed setup at WC by 322.2 ps on the path from
ring_rd_i through the unread count and the watermark compare to watermark_o,
a path from an input to an output that has 20 percent of the period inside
the unit. The watermark level has since been registered in bng_dma, which
delays IRQ_STATUS.WATERMARK and the interrupt by one cycle, and the rows above
are from the layout after that change. Its worst setup path at WC now runs
from end_valid_i to end_ready_o, and its worst hold path at BC is a flop of
the AXI write data that feeds back to itself. The layout took 48 minutes with
a peak of 3.9 GB. A first layout of the same RTL, with the pins one track
apart, met timing (+138.1 ps WC setup, +38.3 ps BC hold) but left two M5
spacing violations between the clk_i pin and its neighbours after 64
iterations of the detailed router. syn/config.mk has since placed the pins of
every unit two tracks apart, except the three units whose pins need every
track (section 4.1).

bng_list_sort has 11,352 cells after layout against 9,403 in make synth. Its
layout took 1 hour 23 minutes beside two other layouts, with a peak of
10.9 GB in detailed routing, more than bng_sched with three times the cells.
The first iterations of the router left about 1,600 violations in the
selection network's wiring, which later iterations cleared. Its worst setup
path at WC runs from cand_valid_i into the precedence registers of the first
stage (s1_precedes_q), and its worst hold figure at WC is the removal check of
the reset at out_valid_o.

bng_sc_lane_copy is one of the eight stage copies of a lane set, 17,071
cells after layout against 15,961 in make synth. Its layout took 1 hour 16
minutes beside two other layouts, with a peak of 6.9 GB. Its worst setup path
at WC runs from step_chunk_i through the read multiplexer to read_b_o, a path
from an input to an output with 20 percent of the period inside the unit,
which inside the block runs from the walk's registers to the f/g elements
(section 3.6). Its worst hold path at BC is a stored element that feeds back
to itself.

bng_ingress holds four fakeram7_2048x39 macros, two per CCE store buffer. Its
layout took 30 minutes beside another layout and a CI run, with a peak of
4.7 GB. Its worst setup path runs from s_axis_tuser_i through the first-beat
logic to fill_start_o, and its worst hold path at BC from the write data
register to the data input of a macro.

bng_regs has 9,963 cells after layout against 6,941 in make synth, among them
the buffers of timing repair and one tie cell per constant input. Its layout
took 31 minutes beside another layout and a CI run, with a peak of 3.8 GB.
Its worst setup path runs from penable_i through the read decode to prdata_o,
a path from an input to an output that has 20 percent of the period for the
unit, and its worst hold paths at BC are flops that feed back to themselves.

bng_sc_ctrl has 8,382 cells after layout against 5,653 in make synth, at 13.7
percent utilization because its die is sized for its pins. Its layout, from
commit 0ac3c37 with the RTL of bng_sc_ctrl as in this tree, took 18 minutes
beside another layout, with a peak of 5.2 GB in detailed routing. Its worst
setup path at WC runs from flag_valid_i to step_valid_o, a path from an input
to an output with 20 percent of the period inside the unit, and its worst hold
path at BC is the root flag register (root_q), which feeds back to itself.

bng_sc_order has 30,474 cells after layout against 26,875 in make synth alone.
Its layout, from commit 0ac3c37, took 51 minutes beside another layout and a
CI run, 31 minutes of them in detailed routing with a peak of 13.0 GB. The
entry type has since moved into bng_pkg, proved equal to the laid-out RTL
with Yosys's equiv passes outside the tree. Its worst setup path at WC runs
from start_i to the hard-decision registers (hard_q), and its worst hold path
at BC is a register of the rank count (need_q), which feeds back to itself.

bng_crc has 32,002 cells after layout against 27,868 in make synth, with its
two constant tables as logic under the raised memory limit of syn/config.mk.
Its layout, from commit 6efee62, took 43 minutes with six threads and no
other layout beside it, 28 minutes of them in detailed routing with a peak of
12.0 GB. Its worst setup path at WC runs from dec_job_i into the kept-entry
registers of bng_crc_table (kept_q), and its worst hold path at BC from a lane
register of bng_crc_table to the syndrome-bit register of bng_crc_paths
(check_sbit_q).

bng_sched took 3 hours 15 minutes on a machine whose load was mostly between
13 and 19 on eight processors, 2 hours 15 minutes of them in detailed routing
with a peak of about 10 GB. Its worst setup path at WC runs from go_i through
the occasion start (start_d) to valid_clear_o, the input-to-output path of
section 3.6, and its worst hold path at BC from the invalid mask of the
enumerator to the drain register (drain_invalid_q).

4.3 Layouts in Progress
-----------------------

bng_ratrec has no finished layout, so it has no sign-off figure. make pnr
UNIT=bng_ratrec was started on commit 58fb589 beside the bng_sched layout,
whose figures are in section 4.2, and its global routes were kept each time
the run was stopped. The RTL of bng_ratrec has since changed by one
assertion and by renamed types and registers, which were proved equal to the
earlier logic (README, known issues). The table below gives the time each
layout took to reach a step and the figures of the flow's global-route
report (5_global_route.rpt), which times both corners in one session with
parasitics estimated from the global routes.

================================  ===========  ===========
Figure                            bng_sched    bng_ratrec
================================  ===========  ===========
cells after synthesis             28,763       46,737
synthesis                         3 min        4 min
placement and clock tree          16 min       28 min
global routing                    27 min       45 min
setup slack, global routes        +203.6 ps    +661.8 ps
hold slack, global routes         +29.2 ps     +31.7 ps
first detailed routing iteration  57 min,      1 h 55 min,
                                  8,356        14,113
                                  violations   violations
peak memory, detailed routing     8.9 GB       14.1 GB
                                  (iteration   (iteration
                                  0)           0)
state when written                finished     stopped in
                                               iteration 1
================================  ===========  ===========

The detailed router of bng_ratrec was stopped three times. The first run was
killed by the kernel when the machine ran out of memory, at 20 percent of its
first iteration with 9.2 GB in use and the router of bng_sched beside it at
9.0 GB. The second, alone with three threads, was stopped in its second
iteration so that a CI run would not share the memory. The third, with four
threads beside smaller layouts and simulations (a load of about 20 on eight
processors), finished its first iteration in 1 hour 55 minutes with 14,113
violations and a peak of 14.1 GB, and was at 10 percent of its second
iteration with 17,259 violations when it was stopped, so that the memory
could go to the smaller units of this section. On the bng_sched run, the
later iterations took about 1.4 times the first, so the detailed routing of
bng_ratrec needs about 4.5 hours on a loaded machine, and must start with no
other layout beside it.

In bng_ratrec, which has no input-to-output path, the worst setup path after
global routing runs from the combining word pointer (cb_word_q) into the
combining buffer, and the worst hold path between two batch registers of the
frozen-set builder.

The units below have not been laid out on this tree. The cell counts are
those of make synth, alone where the unit was run alone.

=================  =======  ================================================
Unit               Cells    State
=================  =======  ================================================
bng_ratrec         39,233   detailed routing not finished, see above
bng_sc_lane_fg     26,990   not run, misses setup alone in make synth
                            (section 3.6)
bng_chanbuf_llr    37,104   not run
bng_chanbuf_setup  38,382   not run
bng_sc_reduce      59,114   not run
=================  =======  ================================================

bng_sc_reduce missed setup alone in make synth, on paths from a register
through its tree to an output that the SDC gives 60 percent of the period.
Its tree now ends at flops of its own, at no cost in cycles, and it meets
setup alone in make synth (section 3.4). It has not been laid out.

4.4 Units Not Laid Out
----------------------

The logic below is not laid out, either because it repeats a unit that is or
because it is the logic of a larger unit outside its sub-units. The cell
counts are those of the make synth VARIANT=scan run of section 3.2, for one
core, except for bng_chanbuf, whose count is from make synth TOP=bng_chanbuf.

====================================================  =======  =====================================
Logic                                                 Cells    Reason
====================================================  =======  =====================================
bng_chanbuf without its sub-units                     2,002    laid out only through bng_chanbuf_llr
                                                               and bng_chanbuf_setup
bng_sc_leaf without its sub-units                     42,180   laid out only through bng_sc_order
                                                               and bng_sc_reduce
bng_list without its sub-units                        10,754   laid out only through bng_list_sort
bng_psum                                              72,966   above 60,000 cells in make synth
                                                               TOP=bng_psum, no sub-units
bng_sc_lanes without its sub-units                    7,280    laid out only through one
                                                               bng_sc_lane_copy and one
                                                               bng_sc_lane_fg
seven more stage copies and f/g crossbars             298,198  the same modules as the one laid out
bng_sc_ctrl, bng_crc and the rest of the second core  all      laid out for one core, the second
                                                               core is the same RTL
bng_top without its units                             19       the GO register stage and the reset
                                                               synchronizer
====================================================  =======  =====================================

5. Untimed Paths and Limits
===========================

The timing of make synth leaves out the effects below, so positive slack before
layout is necessary but not sufficient. The last column says whether make pnr
covers the effect.

====================================  ===============================  =========
Effect                                Reason                           make pnr
====================================  ===============================  =========
reset recovery and removal            the reset tree is built in       timed
                                      layout
clock skew                            the clock is ideal before clock  timed
                                      tree synthesis
wire delay                            no placement, so only pin loads  extracted
                                      are seen
fanout across module ports            buffered per module, so a net    within
                                      that leaves a module is sized    the unit
                                      for a fixed load
paths between units                   a unit laid out alone sees its   not
                                      neighbours only as port budgets  timed
macro timing                          the fakeram7_2048x39 model is    same
                                      given at the typical corner
                                      only
====================================  ===============================  =========

Fanout across module ports shows in drv.rpt. Apart from the unbuffered reset,
six nets per core of the ue build exceed the 320 ps slew limit, at most
547 ps. They are five step stage and chunk bits of bng_sc_ctrl and one write
stage bit of bng_sc_lanes, which fan out to the eight stage copies and, for
the step bits, the partial sums and the leaf. Their delay at that slew is
included in the results above, and layout buffers them.

The clock has no uncertainty in either flow. The layouts time each unit with
the SDC's port budgets, which section 3.4 shows can be tighter or looser than
the unit's real neighbours.

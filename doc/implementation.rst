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
``$(BUILD)/synth/<top>``, and prints the timing summary and the cells of every
instance.

==================  ==========================================================
File                Content
==================  ==========================================================
<top>.v             mapped netlist
cells.rpt           cells and area of every module and of the whole hierarchy
units.rpt           cells of each instance, as printed by make synth
paths_max.rpt       the twenty worst setup paths, one per endpoint
paths_min.rpt       the twenty worst hold paths, one per endpoint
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

2. Constraints
==============

One SDC file holds the constraints of the block. Every port except the clock
carries separate minimum and maximum delays. The neighbouring
blocks are assumed to launch and capture in flops on the same clock, with 40
percent of the period spent outside this block. The table below lists the
constraints.

=====================  ====================  ==================================
Constraint             Value                 Applies to
=====================  ====================  ==================================
clock period           2,604 ps (384 MHz)    clk_i, ideal, no uncertainty
input delay, maximum   1,042 ps              every input except clk_i
input delay, minimum   50 ps                 every input except clk_i
output delay, maximum  1,042 ps              every output
output delay, minimum  50 ps                 every output
input drive            BUFx2_ASAP7_75t_R     every input except clk_i
output load            3.9 fF                every output
false path             from rst_ni           reset synchronizer
false path             to asynchronous pins  every flop, before placement only
=====================  ====================  ==================================

The false paths are the only timing exceptions. rst_ni is asynchronous and is
released through the reset synchronizer. Before placement the synchronized
reset is one unbuffered net to every flop, so its recovery and removal checks
would report the missing reset tree and nothing about the design. Only data
pins are timed until layout buffers the reset, and a placed design sets the
SDC variable reset_buffered to 1 to time the asynchronous pins again.

3. Results
==========

3.1 Whole Block
---------------

make synth ran on the ue build in 66 minutes on a loaded machine, most of it
in Yosys, with a peak of about 4 GB. The table below gives the cells and
area of each unit with its submodules. The two cores differ by a few hundred
cells because ABC maps each instance on its own. The remaining 19 cells are the
GO register stage of bng_top and the reset synchronizer, and bng_ingress holds
the four fakeram7_2048x39 macros, which make up nearly all of its area.

==================  =========  ==========
Unit                Cells      Area (um2)
==================  =========  ==========
bng_ratrec          39,257     5,400
bng_sched           26,780     3,801
bng_dma             11,914     1,745
bng_regs            6,941      955
bng_ingress         1,197      13,577
bng_core, core 0    679,774    86,099
bng_core, core 1    680,210    86,103
whole block         1,446,092  197,683
==================  =========  ==========

A core is well above the 200,000 cells planned for it, and its
bng_crc stays within the 30,000 cells allowed for it. The table below splits
core 0 into its units.

==================  =======  ==========
Unit                Cells    Area (um2)
==================  =======  ==========
bng_sc_lanes        351,498  44,471
bng_sc_leaf         128,344  15,968
bng_list            89,008   10,190
bng_chanbuf         77,488   11,114
bng_crc             27,791   3,794
bng_sc_ctrl         5,639    562
==================  =======  ==========

In bng_sc_lanes each of the eight stage copies takes 15,957 cells (4,080 flops
with their hold multiplexers and the read port) and each of the eight crossbars
with its f/g elements about 26,990. The partial sums take 69,041 of the
list's cells, and the RATE0 and REP sums 59,183 of the leaf's.

Every endpoint meets setup. The worst setup slack is +195.0 ps, the total
negative slack is 0 and the worst hold slack is +43.2 ps with an ideal clock.
The twenty worst setup paths all run from paddr_i into the register file.

3.2 Limiting Paths
------------------

The table below gives the worst setup path into each unit of the front end
and of core 0 where it is below 1,000 ps. It comes from an earlier make synth
run of the whole block on the RTL before the scheduler's start was registered
and before the leaf formed u = x G ahead of the broadcast, and was not
repeated for the run of section 3.1. Core 1 is
within 20 ps of core 0, and every other unit has more than 1,000 ps. Slack is
in picoseconds.

=========================  ======  ============================================
Endpoint unit              Slack   Path
=========================  ======  ============================================
bng_sched_endq             +56.0   s_axis_tuser_i through the first-beat logic
                                   of bng_ingress, the occasion start and stop,
                                   the enumerator's offer and the
                                   outstanding-job adder to the end-record
                                   queue
bng_regs                   +195.0  paddr_i to the register file
bng_sched                  +276.6  s_axis_tuser_i to the occasion state
bng_sc_order               +467.8  stage register of bng_sc_ctrl through the
                                   pointer table, the crossbar and the f/g
                                   elements to the least-reliable capture
bng_sc_leaf                +501.4  least-reliable order to the next chained
                                   round
bng_sc_reduce              +596.8  captured LLRs through the adder tree to the
                                   RATE0 and REP sums
bng_sc_lane_copy           +622.6  stage register of bng_sc_ctrl through the
                                   pointer table, the crossbar and the f/g
                                   elements to the stage copy
bng_psum                   +641.4  all-flagged answer of bng_crc through the
                                   walk's stop decision and the leaf's write
                                   enable to the partial sums
bng_crc_table              +717.5  job's K in the channel buffer through the
                                   decode start to the table walk
bng_sched_enum             +735.4  s_axis_tuser_i to the enumerator
bng_dma                    +760.4  psel_i to the DMA's register view
bng_ingress                +777.3  s_axis_tuser_i to the fill state
=========================  ======  ============================================

3.3 Units Alone
---------------

A unit synthesized alone with make synth TOP=<unit> sees the SDC's 40 percent
budgets on its own ports, although inside the block most of them are driven
by flops or drive flops. A path from an input to an output then has 20 percent
of the period left. The table below gives the unit runs and, where they fail,
the ports whose budgets overstate the real driver.

=============  =======  ===========  ==========================================
Unit           Cells    Worst slack  Limiting path
=============  =======  ===========  ==========================================
bng_sc_lanes   351,897  -1047.7 ps   step_stage_i through the pointer table,
                                     the crossbar and the f/g elements to
                                     child_llr_o (4,096 endpoints) and to the
                                     stage copies (16,750 endpoints, at worst
                                     -127.0 ps)
bng_sc_leaf    128,405  +78.9 ps     u = x G registered per candidate; before
                                     that 122,019 cells and -194.6 ps from
                                     sel_choice_i to leaf_o (234 endpoints)
bng_psum       68,359   -1.0 ps      rd_chunk_i through the read port to rd_o,
                                     4 endpoints
bng_list       88,339   -1.0 ps      psum_rd_chunk_i through the partial-sum
                                     read port, 4 endpoints
bng_crc        27,868   +79.4 ps
bng_sc_ctrl    5,653    +352.2 ps    flag_valid_i to step_valid_o
bng_list_sort  9,677    +997.7 ps
bng_chanbuf    77,488   +1152.1 ps
=============  =======  ===========  ==========================================

In the block, step_stage_i and rd_chunk_i come from registers of bng_sc_ctrl,
sel_choice_i from the output register of bng_list_sort, and child_llr_o and
rd_o lead to flops of the stage copies and the leaf processors. The same paths
pass in the whole-block run of section 3.2. The walk controller's
label lookup passes alone with a full input budget on labels_i.

3.4 Failing Paths
-----------------

The table below lists the failing path groups of earlier runs and what was
done about each. The first four were found in a run of the front end with the
cores as black boxes. The last column gives the slack after the fix in the
make synth run of section 3.1.

==================================  ========  ========  ========================
Path                                Before    After     Fix
==================================  ========  ========  ========================
paddr_i through the GO and ABORT    -426.6    passes    go, abort and discard
decode, scheduler start and stop,   ps                  registered in bng_top
to the end-record queue                                 between bng_regs and
                                                        bng_sched
paddr_i through the GO decode to    -79.3 ps  passes    same register stage
the pending shadow enables
s_axis_tvalid_i through             -75.2 ps  passes    fill_start_o built as a
fill_start_o, the scheduler start                       short cone of its own in
and stop, to the end-record queue                       bng_ingress
paddr_i through the read decode     -307.2    passes    decode, checks and read
and mux to prdata_o                 ps                  data registered in the
                                                        APB setup phase
s_axis_tuser_i through the          -36.8 ps  passes    occasion start decided
occasion start and stop to the                          a cycle ahead and taken
end-record queue                                        from a register in
                                                        bng_sched
==================================  ========  ========  ========================

The GO register stage makes GO, ABORT and DISCARD take effect one cycle after
the APB access. The shadow copy still holds the configuration of the GO
write, because the live registers can change at the earliest in the access
phase of the next APB transfer, two cycles later.

The s_axis_tuser_i path failed by 36.8 ps with the cores as black boxes, and
passed by only 56.0 ps in the earlier whole-block run of section 3.2. The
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

4. Untimed Paths and Limits
===========================

The timing of make synth leaves out the effects below, so positive slack before
layout is necessary but not sufficient.

======================================  =======================================
Effect                                  Reason
======================================  =======================================
reset recovery and removal              the reset tree is built in layout
clock skew and uncertainty              the clock is ideal before clock tree
                                        synthesis
wire delay                              no placement, so only pin loads are
                                        seen
fanout across module ports              buffered per module, so a net that
                                        leaves a module is sized for a fixed
                                        load
macro timing                            the fakeram7_2048x39 model is given at
                                        the typical corner only
the scan build                          make synth VARIANT=scan has not been
                                        run
======================================  =======================================

Fanout across module ports shows in drv.rpt. Apart from the unbuffered reset,
six nets per core exceed the 320 ps slew limit, at most 547 ps. They are five
step stage and chunk bits of bng_sc_ctrl and one write stage bit of
bng_sc_lanes, which fan out to the eight stage copies and, for the step bits,
the partial sums and the leaf. Their delay at that slew is included in the
results above, and layout buffers them.

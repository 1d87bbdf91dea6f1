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

The whole ue build does not synthesize within this machine's time, because
ABC alone ran for more than an hour on the lanes of bng_sc. make synth
therefore runs twice. The front end is bng_top with bng_core as a black box,
and the core is bng_core on its own. Both runs use the same script and SDC,
so the core's ports carry the same 40 percent budgets as the block's ports.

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
``$(BUILD)/synth/bng_top`` and ``$(BUILD)/synth/bng_core``, and prints the
timing summary and the cells of every instance. ``make synth TOP=<module>``
runs one module alone.

==================  ==========================================================
File                Content
==================  ==========================================================
bng_top.v           mapped netlist
cells.rpt           cells and area of every module and of the whole hierarchy
units.rpt           cells of each unit, as printed by make synth
paths_max.rpt       the twenty worst setup paths, one per endpoint
paths_min.rpt       the twenty worst hold paths, one per endpoint
drv.rpt             slew and capacitance violations
check.rpt           netlist check
timing.rpt          worst and total negative slack and failing endpoints
yosys.log, sta.log  tool logs
==================  ==========================================================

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

3.1 Front End
-------------

The table below gives the cells and area of each front-end unit from make
synth TOP=bng_top SYN_PARTS=bng_top, with its submodules, for the ue build
with two cores as black boxes.

===============  ======  ==========
Unit             Cells   Area (um2)
===============  ======  ==========
bng_ratrec       39,190  5,395
bng_sched        26,875  3,804
bng_dma          11,911  1,745
bng_regs          6,920  955
bng_ingress       1,194  13,576
front end        86,111  25,478
===============  ======  ==========

The worst setup slack is -36.8 ps with 352 failing endpoints and a total
negative slack of -8,641.3 ps. Every failing path starts at s_axis_tuser_i,
passes the first-beat logic of bng_ingress, the scheduler's occasion start and
stop, the enumerator's offer and the outstanding-job adder, and ends in the
write decode of the end-record queue. The worst hold slack is +41.6 ps with
an ideal clock. bng_ingress holds the four fakeram7_2048x39 macros, which make
up nearly all of its area. The only slew and capacitance violations are on
the synchronized reset net, which drives every flop unbuffered.

3.2 Core
--------

No run of the whole core finished in time for this document, because ABC
spent more than an hour on the lanes of bng_sc alone. Three core units were
synthesized alone with make synth TOP=<unit>, which puts the SDC's 40 percent
budgets on their ports. The table below gives the results.

=============  =======  ==========  ===========  ============================
Unit           Cells    Area (um2)  Worst slack  Limiting path
=============  =======  ==========  ===========  ============================
bng_crc        27,868   3,805       +79.4 ps
bng_list       88,339   10,138      -1.0 ps      psum_rd_chunk_i to the
                                                 partial-sum read (4
                                                 endpoints)
bng_sc_leaf    122,019  15,237      -194.6 ps    sel_choice_i to the leaf
                                                 state (234 endpoints)
=============  =======  ==========  ===========  ============================

Both failing groups start at input ports. Inside the core these ports are
driven from registers of bng_sc and bng_list, so the port budget overstates
their delay, and only a run of the whole core can settle them. The partial
sums take 68,359 of the list's cells and the RATE0 and REP sums 59,193 of the
leaf's. The lanes and the walk controller are untimed, and the area of a whole
core is not measured.

3.3 Failing Paths
-----------------

The table below lists the failing path groups of the first front-end run and
what was done about each. The slack after the fix is from the run in section
3.1.

==================================  ========  ========  ========================
Path                                Before    After     Fix
==================================  ========  ========  ========================
paddr_i through the GO and ABORT    -426.6    -36.8 ps  go, abort and discard
decode, scheduler start and stop,   ps        (path     registered in bng_top
to the end-record queue                       below)    between bng_regs and
                                                        bng_sched
paddr_i through the GO decode to    -79.3 ps  passes    same register stage
the pending shadow enables
s_axis_tvalid_i through             -75.2 ps  passes    fill_start_o built as a
fill_start_o, the scheduler start                       short cone of its own in
and stop, to the end-record queue                       bng_ingress
paddr_i through the read decode     -307.2    passes    decode, checks and read
and mux to prdata_o                 ps                  data registered in the
                                                        APB setup phase
s_axis_tuser_i through the          +35.4 ps  -36.8 ps  open
occasion start and stop to the      (one
end-record queue                    core)
==================================  ========  ========  ========================

The GO register stage makes GO, ABORT and DISCARD take effect one cycle after
the APB access. The shadow copy still holds the configuration of the GO
write, because the live registers can change at the earliest in the access
phase of the next APB transfer, two cycles later.

The open path grew with the second core's credit and offer logic. Using a
registered stop for the end record of a stopped occasion, or comparing the
registered outstanding count instead of the adder's output for the drain
decision, would remove the stream input from it.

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
paths between the front end and the     the core is a black box in the front
core                                    end run, and its own run sees its
                                        ports with the 40 percent budgets
the core                                no core run has finished yet
======================================  =======================================

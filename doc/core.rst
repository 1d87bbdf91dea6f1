.. ============================================================================
.. core.rst : decoder core microarchitecture
.. ============================================================================

==============================
Bingen-SCL Decoder Core
==============================

1. Structure
============

A decoder core is the wrapper bng_core around four units. bng_chanbuf holds two
channel buffers, so rate recovery loads one while the other is decoded.
bng_sc walks the decoding tree and runs the f and g steps of all eight paths.
bng_list keeps the path metrics and partial sums and runs the selection
network bng_list_sort. bng_crc keeps the per-path CRC state and makes the final
choice. The signals between them are specified in the unit interface document,
section 10.

2. Channel Buffers
==================

Each buffer holds 512 channel LLRs, the frozen mask, the job descriptor, the
node labels and the K map, all in flops. bng_crc_kmap builds the K map from
load_start on, four pattern entries a cycle, so it is ready 42 cycles after
load_start. bng_sc_label labels the job's own tree two cycles after load_done.
The root is heap index 0 and node (d, j) has index 2^d - 1 + j. A buffer is
ready at the later of load_done + 4 and load_start + 43.

3. Tree Walk and Lanes
======================

The walk controller numbers nodes from 1 at the root, descends to 2g, and after
a leaf climbs the trailing ones of g to the next sibling. It ends when it
climbs back to the root. The label of the next node is read one cycle ahead, so
no search is needed. The leaf set is one function (is_leaf) of the label and
the node size.

Each of the eight lanes owns one copy of tree stages 1 to 8 (node sizes 2 to
256), 510 LLRs of 8 bits, with stage s at offset 2^s - 2. Size-1 nodes are
always leaves and are taken straight from the step output, so stage 0 is not
stored. A step on a parent of size 2^s reads stage s through the 8-to-8 lane
crossbar, computes f or g for 64 elements and writes stage s - 1 of the lane's
own copy, in max(1, 2^(s-1)/64) cycles. The root reads the channel buffer
directly.

The pointer table holds, for every slot and stage, the lane whose copy has the
slot's LLRs (3 bits each). A selection copies pointers, ptr[i] = ptr[parent[i]],
and a step sets the written stage of each active lane to the lane itself.
Steps and broadcasts never share a cycle. Assertions check that every active
slot reads an active copy and that no lane writes a stage being read.

4. Leaves and Selection
=======================

A RATE0 leaf reduces its LLRs 64 at a time and sends an ADD operation to
bng_list one cycle after the last chunk, while the walk goes on. A single-bit
leaf sends a SELECT operation.

bng_list forms two candidates for every active slot, at index 2p + c, and the
two-stage network bng_list_sort orders them by (metric, index). The first stage
compares every pair of the 16 candidates and registers the 120 outcomes. The
second counts each candidate's rank from them and picks the survivor of each
rank. The survivors are broadcast two cycles after acceptance, and the metrics
are renormalized in the broadcast cycle.

An unchained operation is accepted once no round is in flight, from the cycle
after a broadcast, and slot p adds entry p of the deltas. A round that follows
an unchained operation therefore takes three cycles. A chained SELECT is
accepted in the broadcast cycle of the round it follows, and survivor i (parent
p, choice c) adds entry 2p + c of the deltas to its metric as it leaves the
network, before renormalization. Every candidate of the round is offset by the
same amount, so the order and the renormalized metrics are those of the
algorithm, and the subtract stays off the candidate path. Such a candidate is
still the path's sum of penalties less earlier renormalizations, so it keeps
within the bound of 65,024, and the RTL asserts the bound on every candidate.
Chained rounds issue every second cycle. A chained operation offered before the
broadcast cycle waits for it, and ready is low for a chained operation in any
other cycle. The chain bit of an ADD is ignored.

The partial sums hold 511 bits per slot. Stage j keeps the combined bits of the
last finished left child of size 2^j. A leaf's x is combined upward in one
cycle and written at its first left-child ancestor. The broadcast permutes the
partial sums before the write. Both happen in the cycle they arrive, so the
partial sums keep up with a broadcast in every cycle.

5. CRC and Result
=================

bng_crc keeps, per slot, the 24-bit syndrome, the 4-bit RNTI mask, the flag and
164 decided bits, all permuted by the broadcast. A leaf's information bits (up
to 32) update the syndrome in one cycle, and the CRC bits of the leaf are
checked in the next, which is when all_flagged is reported. After the last
leaf a three-cycle ranking finds the chosen slot and the margin, and the result
register is latched in one cycle, which also releases the channel buffer. The
payload is then read out through a copy of the K map, eight information bits a
cycle, while the next decode runs, and the result is offered to the DMA 22
cycles after the latch.

6. Cycles
=========

The table below gives the cycles of one decode at N = 512 with the RATE0 and
single-bit leaf set, from make core-cycles.

=====  =====  =============  ==================  ==============
A      E      step cycles    selection rounds    decode cycles
=====  =====  =============  ==================  ==============
40     1024   234            64                  449
100    512    384            124                 785
140    2048   462            164                 983
=====  =====  =============  ==================  ==============

Each information bit costs its step and three cycles of selection. The budget's
figure of 500 cycles a decode assumes the fast leaves and two-cycle selection
rounds, and neither is built yet.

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
choice. The signals between them are specified in Bingen-SCL Unit Interfaces,
section 10.

2. Channel Buffers
==================

Each buffer holds 512 channel LLRs, the frozen mask, the job descriptor and the
node labels, all in flops. bng_sc_label labels the job's own tree two cycles
after load_done. The root is heap index 0 and node (d, j) has index
2^d - 1 + j. A buffer is ready at load_done + 4. No per-job interleaver map is
built, because the CRC unit walks the constant pattern itself (section 5.1),
so a buffer is released when its result is latched.

The LLRs of both buffers are placed in the sub-unit bng_chanbuf_llr, and the
frozen masks and labels, with the labeler, in bng_chanbuf_setup, so that each
part can be laid out alone. The job descriptors and the buffer states stay in
bng_chanbuf.

3. Tree Walk and Lanes
======================

The walk controller numbers nodes from 1 at the root, descends to 2g, and after
a leaf climbs the trailing ones of g to the next sibling. It ends when it
climbs back to the root. On a descent from node g it reads the labels of both
children through the register that holds g, and keeps the right child's label
in a small table indexed by node size. A climb takes the label of the sibling
it reaches from that table, so the climb arithmetic stays off the wide label
multiplexer and no search is needed. The leaf set (Bingen-SCL Algorithm, section
6.2) is one function of the label and the node size. Steps issue back to back,
one chunk a cycle.

The walk stops issuing as soon as bng_crc reports every path flagged, at any
point of the decode. A node whose chunks have begun issues the rest, and a leaf
in progress offers no further operation but lets one already offered complete,
so the walk ends with no round in flight. After the last leaf the walk counts
the leaves whose answer from bng_crc is still due and raises dec_end once the
last answer has come.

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

Each leaf kind has its own processor, and all of them send their list
operations through one request register in bng_sc_leaf. The table below gives
the cycle in which each kind first offers an operation, counted from the
leaf's last step, and its number of selection rounds for a leaf of Nv bits.

============  ===========  ==================
Leaf          First offer  Selection rounds
============  ===========  ==================
RATE0         2 (ADD)      none
single bit    1            1
REP           2            1
RATE1         2            min(7, Nv)
SPC           3            min(8, Nv) - 1
============  ===========  ==================

RATE0 and REP leaves are reduced by bng_sc_reduce, 64 LLRs a cycle per lane as
the steps produce them. Two adder trees give the penalty of deciding all zeros
(the magnitudes of the negative LLRs) and of deciding all ones (the positive
LLRs), summed over the chunks. A RATE0 leaf sends the first as an ADD while the
walk goes on, and a REP leaf offers both as the two deltas of one SELECT. The
sums end in the accumulator registers of bng_sc_reduce. The request register
takes only the operation in the cycle the last chunk is summed, and the deltas
are read from the accumulators while the request is offered. No round is in
flight then, so bng_list takes the request in its first cycle, before the next
chunk can change the accumulators.

A RATE1 or SPC leaf has at most 32 bits, so its LLRs come from one step.
bng_sc_order captures their magnitudes and hard decisions, and from the next
cycle on a 32-entry minimum tree per lane takes out one position a cycle, by
magnitude and then by position, until it holds min(L, Nv) positions. Every
descendant of a path inside the leaf shares that path's LLRs and order, so a
slot keeps only the lane it descends from (its origin), the positions it has
flipped against that lane's hard decisions, and the parity of its flips. The
broadcast permutes them like the pointer tables. Round r flips the position of
rank r in a RATE1 leaf and of rank r + 1 in an SPC leaf. The first round is
loaded in the cycle its rank is found. The request register is free in that
cycle, because no round is in flight and a RATE0 ADD still held there is
accepted in it. As with the sums, the register takes only the operation, and
the deltas are read from the rank registers of bng_sc_order in the next cycle,
in which bng_list takes the round. In an SPC leaf the first round carries
the parity penalty in both deltas, which gives the same metrics as adding the
penalty before the round.

Every later round is formed in the cycle after its predecessor is accepted and
is offered as a chained operation, with one delta pair per source candidate
2p + c, in the predecessor's broadcast cycle. bng_list broadcasts exactly two
cycles after it accepts a SELECT and takes a chained operation in the
broadcast cycle, so every chained round is taken in the cycle it is first
offered. Round r needs rank r (RATE1) or r + 1 (SPC), and by the cycle the
round is formed the minimum tree has found 2r (RATE1) or 2r + 1 (SPC) ranks, or
all min(L, Nv) of them, so the rank is always there in time. A round is
therefore never late, and the leaf has no second way to offer one. Assertions
check that a flip leaf never misses the cycle of a round, that it never waits
with nothing offered or in flight, and that every chained operation, every sum
and every first round is taken when offered. The proof run by make formal
shows the same properties in every reachable state, with no depth bound, and
takes the handshakes of bng_list and the walk controller as assumptions.

Between broadcasts the leaf registers, for each of the 16 candidates, the
codeword x it would finish with, including the SPC parity fix on the rank-0
position, and its information bits u = x G. In the last broadcast cycle every
slot takes x and u of its source candidate. The leaf writes x to the partial
sums and gives u to bng_crc, with the count Nv for RATE1, Nv - 1 for SPC (u_0
is frozen and left out) and 1 for REP and single bits. The broadcast reaches
both through one 16-to-1 multiplexer and no XOR, because it arrives from the
flops of the selection network and goes on into the CRC and partial-sum logic
in the same cycle. The walk issues its next step in the cycle after that
broadcast.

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
the decided bits, and checks the information bits of each leaf a few cycles
behind the walk. It is split into the table walk (bng_crc_table), the leaf
queue (bng_crc_queue), the path state and checks (bng_crc_paths), and the final
choice with the result register (bng_crc). The scan build adds bng_rntirec
after the result register.

5.1 Table Walk
--------------

Entry t of the 164-entry input-bit interleaver pattern holds a value P. A job
with K information bits keeps the entries with P >= 164 - K, in table order,
and its j-th kept entry gives PI(j) = P - 164 + K. The syndrome column of a
payload bit is then x^(163 - P) mod g(x), and a CRC bit has index k = P - 140,
so neither depends on K. The table walk therefore steps through the constant
pattern in chunks of four entries, and the columns, CRC bit indices and
pattern values of a chunk come from one constant table in bng_crc_pkg, built at
elaboration from the pattern and the x^m table. The only per-job input is
164 - K.

A visit takes, in one cycle, the kept entries of the current chunk that are
not yet taken, up to the bits left in the leaf being checked. The walk then
moves to the next chunk that holds a kept entry, skipping the others at no
cost. The kept entries of one leaf can be spread over several chunks, because
each run of the pattern keeps only its tail. The table below gives the most
visits a leaf with b information bits takes, over every K and every first bit.
An assertion checks the bound on every leaf.

==========  ======  ==========  ======  ==========  ======
b           visits  b           visits  b           visits
==========  ======  ==========  ======  ==========  ======
1           1       9 to 12     6       21, 22      10
2           2       13 to 15    7       23 to 26    11
3, 4        3       16, 17      8       27 to 30    12
5, 6        4       18 to 20    9       31, 32      13
7, 8        5
==========  ======  ==========  ======  ==========  ======

5.2 Leaf Queue
--------------

The broadcasts that come between two leaves are composed into one parent map,
which the later leaf carries, so the queue holds leaves only. A leaf is visited
in the cycle it arrives when nothing waits ahead of it. Otherwise it is
written into a queue of six entries of up to six bits per slot, and the leaf
being visited keeps its remaining bits, up to 32 per slot, in a register of its
own.

Bingen-SCL Unit Interfaces (section 10.2) requires a leaf with b information
bits to come at least 2 max(1, min(7, b)) cycles after the previous leaf. The
visit bound above never exceeds that spacing, so the work left never exceeds
13 visits. A leaf of seven or more bits comes at least 14 cycles after the
previous one and always finds the queue empty, and at most six shorter leaves
wait at once. The checks of a leaf therefore finish at most 13 cycles after
its leaf_valid, and in the next cycle when the queue is empty and the leaf
needs one visit. Assertions check the spacing, that the queue never overflows
and that a waiting leaf fits its entry.

The walk keeps two cycles more than that spacing. After a leaf's last
broadcast the walk issues its next step in the following cycle, the next
leaf offers its first round no earlier than the cycle after its step, and
bng_list broadcasts two cycles after it accepts. A leaf with b information
bits therefore comes at least 2 max(1, min(7, b)) + 2 cycles after the
previous leaf or the decode start. A single bit can come at exactly that
spacing, and a RATE1 leaf of eight or more bits one cycle later. The table
below gives the largest queue each spacing allows, with the visit bound above.

=====================================  ==========  ========
Spacing                                required    walk
=====================================  ==========  ========
leaves waiting at most                 6           3
bits of a waiting leaf at most         6           5
queue entries left free                0           3
bits left free in an entry             0           1
=====================================  ==========  ========

make formal proves the walk's spacing on bng_sc_ctrl and bng_sc_leaf, and
both columns on bng_crc_queue with the visit bound assumed (Bingen-SCL Test
Plan, section 6). Leaf sizes are powers of two, so a leaf carries 1, 2, 3, 4,
7, 8, 15, 16, 31 or 32 bits, and the widest leaf that can wait at the walk's
spacing has four bits. The proof does not use the leaf set and gives five.

5.3 Checks and Decided Bits
---------------------------

A visit is a two-stage pipeline. In the visit cycle the first visit of a leaf
permutes the syndromes, masks, flags and decided bits by the leaf's parent
map. The payload columns of the visit's bits are then added to the syndromes
and the bits are written into the rows. In the next cycle the visit's CRC bits
are checked against the updated syndromes and the masks and flags are updated.
A check made after its own visit sees the same syndrome bit as one made at the
end of the leaf, because the interleaver places every CRC bit after the
payload bits it depends on (Bingen-SCL Algorithm, section 10.3). When the
last visit of a leaf has been checked, flag_valid is given, with all_flagged
set when every slot active at that leaf is flagged. The finding is kept for the
rest of the decode and gives the result's early flag.

Bit p of a row holds the decided bit of the table entry with P = p, so payload
bit i of a job is at p = i + 140 - A. A visit writes its bits at fixed
positions selected by the chunk number, and no shifter is needed. A row holds
140 bits in the ue build and 156 in the scan build, which also keeps CRC bits 8
to 23 for the residue.

5.4 Final Choice and Result
---------------------------

After the last leaf, and once every queued leaf has been checked, a
three-cycle ranking finds the chosen slot and the margin. The result register
is then latched in one cycle, which also releases the channel buffer. The
payload is shifted down by 140 - A, 16, 4 or 1 bits a cycle, and the result is
offered to the DMA at most 14 cycles after the latch (in the next cycle when
A = 140). The next decode runs meanwhile.

In the scan build bng_rntirec sits between the result register and the core's
result port. It forms the recovered RNTI, whose bit 15 - t is CRC bit 8 + t of
the chosen path XOR its syndrome bit 15 - t, and reports the decode when an
unflagged path was chosen and the margin is at least the job's threshold. A
result that is not reported carries margin, RNTI and payload of 0. The RNTI
slot is always 0.

6. Cycles
=========

The table below gives the cycles of a decode at N = 512 from make
core-cycles, beside the model's step cycles and selection rounds for the same
code (Bingen-SCL Algorithm, section 14). Busy cycles run from the decode start
to the end of the walk's handshake with bng_crc, and start to start is the mean
interval of back-to-back decodes.

=====  =====  ===========  ======  ======  ==============
A      E      step cycles  rounds  busy    start to start
=====  =====  ===========  ======  ======  ==============
40     1024   66           55      232     233
100    512    86           83      333     334
140    2048   104          112     420     421
=====  =====  ===========  ======  ======  ==============

A leaf costs its steps, two cycles a round, and the cycles before its first
offer in the table of section 4. The walk issues its next step in the cycle
after the last broadcast, and RATE0 sums overlap the walk. At A = 140 the
steps and rounds take 104 and 224 cycles, and the first offers of the 12 REP,
10 RATE1 and 12 SPC leaves about 80 more. The remaining busy cycles, which
include the decode start and end, were not broken down further. The budget is
500 cycles start to start.

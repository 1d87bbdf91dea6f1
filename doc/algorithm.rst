.. ============================================================================
.. algorithm.rst : decoding algorithm of the RTL and the fixed-point model
.. ============================================================================

=======================
Bingen-SCL Algorithm
=======================

1. Overview
===========

Bingen-SCL decodes NR PDCCH polar codes (TS 38.212, sections 5.3.1, 5.4.1 and
7.3) by CRC-aided successive-cancellation list decoding with list size L = 8.
This document gives the algorithm exactly as the RTL and the fixed-point C model
implement it. Every rule here is normative for both. Where the standard leaves a
choice open (number formats, leaf rules, tie rules, the CRC check order), the
choice made here is the one both implement.

The double-precision model runs the same algorithm with unquantized LLRs and
floating-point metrics. It differs only where section 13 says so.

2. Number Formats
=================

The formats below are used throughout.

============================  =========================  ====================
Quantity                      Format                     Range
============================  =========================  ====================
stream LLR                    8-bit two's complement     -128 to +127
stored LLR (CCE store)        6-bit two's complement     -31 to +31
channel and internal LLR      8-bit two's complement     -127 to +127
path metric                   16-bit unsigned            0 to 65,024
margin                        16-bit two's complement    -32,768 to +32,767
============================  =========================  ====================

A positive LLR favours bit 0. The hard decision of an LLR a is HD(a) = 1 when
a < 0 and 0 otherwise, so a zero LLR decides 0.

Ingress saturates each stream LLR to [-31, +31]. Rate recovery adds repetitions
with saturation to [-127, +127]. Every f and g result saturates to
[-127, +127]. The value -128 never occurs after ingress.

3. Code Parameters
==================

A job has a payload size A (12 to 140) and a rate-matched length E. K = A + 24.
A job with E < K is invalid and is not decoded.

The mother code length N = 2^n follows TS 38.212, section 5.3.1, with
n_max = 9 and n_min = 5, in integer arithmetic:

1. c = ceil(log2(E)).
2. n1 = c - 1 if 8E <= 9 * 2^(c-1) and 16K < 9E, otherwise n1 = c.
3. n2 = ceil(log2(8K)).
4. n = max(min(n1, n2, 9), 5).

The rate-matching mode follows TS 38.212, section 5.4.1.2:

* repetition when E >= N,
* puncturing when E < N and 16K <= 7E,
* shortening otherwise.

4. Frozen Set
=============

Let J(n) be the sub-block interleaver of TS 38.212, section 5.4.1.1: for
0 <= n < N, i = floor(32n / N) and J(n) = P(i) * (N / 32) + (n mod (N / 32)),
with P the 32-entry pattern of the tables package. The excluded set X is empty
for repetition. For puncturing, X holds J(n) for 0 <= n < N - E, and in
addition the positions 0 to T - 1, where T = ceil(3N/4 - E/2) when 4E >= 3N and
T = ceil(9N/16 - E/4) otherwise. For shortening, X holds J(n) for E <= n < N.
In integer form T = ceil((3N - 2E) / 4) and T = ceil((9N - 4E) / 16).

The reliability sequence of the tables package lists the 512 positions below
512 in order of increasing reliability. Restricted to the positions below N it
gives the order for length N. The information set is the K most reliable
positions of that order that are not in X. Every other position is frozen to 0.

5. Rate Recovery
================

The E stored LLRs e_0 to e_(E-1) of a job are read from the CCE store from LLR
index first_cce x CCE_LLRS on. Rate recovery builds the N-entry circular-buffer
vector y and then the channel LLRs. All sums saturate to [-127, +127].

* Repetition: y_n is the saturating sum of every e_k with k mod N = n, added in
  increasing k.
* Puncturing: y_n = 0 for n < N - E and y_(k + N - E) = e_k.
* Shortening: y_k = e_k for k < E and y_n = +127 for n >= E.

The channel LLR of codeword bit J(n) is y_n, for every n. Because each step is
a saturating addition in increasing k, the result equals the saturating sum of
the repetitions in that order. Note that the sum saturates at every step, so
the order is part of the definition.

6. Decoding Tree and Leaves
===========================

The decoding tree of a code of length N has nodes v = (d, j) at depth d = 0 to
n and index j = 0 to 2^d - 1. Node (d, j) has size S = N / 2^d and covers the
bit positions j S to (j + 1) S - 1. Nodes are numbered in heap order,
h = 2^d - 1 + j, so the root is node 0 and the tree for N = 512 has 1,023
nodes.

6.1 Labels
----------

Every node is labelled from the frozen set, bottom-up:

==========  =====================================================
Label       Positions of the node
==========  =====================================================
RATE0       all frozen
RATE1       all information
REP         all frozen except the last
SPC         all information except the first
GENERIC     any other pattern
==========  =====================================================

A node of size 1 is RATE0 when frozen and RATE1 when information. A node of
size 2 with the pattern (frozen, information) is both REP and SPC and is
labelled REP. Bottom-up, a node of size 2S is RATE0 when both children are
RATE0, RATE1 when both are RATE1, REP when the left child is RATE0 and the
right child is REP, SPC when the right child is RATE1 and the left child is SPC
or a REP node of size 2, and GENERIC otherwise. The last case is needed
because a size-2 node (frozen, information) is labelled REP although its
pattern is also SPC. For size 2 the children's labels (size 1) give RATE0,
RATE1, REP (left RATE0, right RATE1) and GENERIC (left RATE1, right RATE0).

6.2 Leaf Set
------------

A node is a leaf of the tree walk when its label and size are in the leaf set
below. Every other node is split into its two children, so RATE1 and SPC nodes
larger than LEAF_MAX are split, and a GENERIC node of size 2 becomes a single
bit and a RATE0 bit.

==========  ==============================
Label       Leaf sizes
==========  ==============================
RATE0       every size
REP         every size from 2
RATE1       1 (single bit) to LEAF_MAX (32)
SPC         up to LEAF_MAX (32)
==========  ==============================

The RTL and the fixed-point model use this one leaf set. The root is never a
leaf, because K is at least 36, which makes N larger than LEAF_MAX.

7. Tree Walk
============

The walk visits nodes in SC order, left subtree before right. Each path holds
LLRs alpha_v for the node it is at and partial sums beta_v (S bits) for every
finished node.

* The root's LLRs are the N channel LLRs, shared by all paths.
* Left child l of v (size S): alpha_l[i] = f(alpha_v[i], alpha_v[i + S/2]) for
  i < S/2, with f(a, b) = sign(a) sign(b) min(\|a\|, \|b\|), where sign(0) = +1.
* Right child r of v: alpha_r[i] = sat(alpha_v[i + S/2] + (1 - 2 beta_l[i])
  alpha_v[i]), where sat clips to [-127, +127].
* When both children are done, beta_v = (beta_l XOR beta_r, beta_r), the first
  S/2 bits being the XOR.
* At a leaf, beta_v is the codeword x of the leaf, given by the leaf rule.

Computing a child's LLRs is one node step. For the cost count, a node step of a
node of size S takes ceil(S / 128) cycles, because each lane has 64 elements
and the child has S/2 entries.

8. Leaf Rules
=============

Each path p has a metric M_p. The penalty of deciding bit b against LLR a is
\|a\| when b differs from HD(a) and 0 otherwise. A leaf rule produces, for each
path, the codeword bits x (to the partial sums) and the information bits u of
the leaf (to the CRC and the decided bits). For a leaf of size Nv,
u = x G_Nv, where G_Nv is the n-fold Kronecker power of F = [[1, 0], [1, 1]];
G_Nv is its own inverse over GF(2). The information bits of a leaf are the u
bits at its information positions, in increasing position order.

The alpha values below are the path's own leaf LLRs.

8.1 RATE0
---------

x = 0. Every active path adds the penalty of every entry:
M_p += sum of \|alpha[i]\| over alpha[i] < 0. There is no selection, and the
metrics are not renormalized afterwards.

8.2 Single Bit
--------------

Each active path gives two candidates, bit 0 with M_p + penalty(0, alpha) and
bit 1 with M_p + penalty(1, alpha). One selection round (section 9) follows.
x = u = the chosen bit.

8.3 REP
-------

Each active path gives two candidates: x = all zeros with M_p + sum of
\|alpha[i]\| over alpha[i] < 0 (choice 0), and x = all ones with M_p + sum of
\|alpha[i]\| over alpha[i] > 0 (choice 1). One selection round follows. The one
information bit is u_(Nv-1) = the chosen x value.

8.4 RATE1
---------

Each path starts from beta = HD(alpha). Its positions are ordered by \|alpha[i]\|
ascending, ties by position ascending, giving i_1, i_2 and so on. For
t = 1 to R = min(L - 1, Nv) there is one selection round. In round t each
active path gives two candidates: keep (choice 0, metric unchanged) and flip
beta[i_t] (choice 1, metric + \|alpha[i_t]\|). A survivor inherits its parent's
beta, order and alpha, with the flip applied if it chose 1. After round R,
x = beta.

8.5 SPC
-------

Each path starts from beta = HD(alpha) with parity gamma = XOR of beta, and
orders its positions as for RATE1. It first adds the parity penalty,
M_p += gamma \|alpha[i_1]\|, with no selection. Let R = min(L, Nv). For t = 2 to
R there is one selection round: keep (choice 0, metric unchanged) and flip
beta[i_t] (choice 1, metric + \|alpha[i_t]\| + (1 - 2 gamma) \|alpha[i_1]\|, and
gamma of that child becomes gamma XOR 1). After the last round each path sets
beta[i_1] = beta[i_1] XOR gamma, which makes the parity even, and x = beta.
Because i_1 carries the parity, an SPC leaf has R - 1 selection rounds.

9. List Selection
=================

At decode start only slot 0 is active, with metric 0. In a selection round each
active slot p gives two candidates (p, c) for c = 0 and 1 with metrics m(p, c).
Candidates are ordered by metric ascending, then by parent slot p ascending,
then by choice c ascending. The first min(L, 2 x active) candidates survive,
and survivor i takes slot i, with parent p and choice c. The number of active
slots becomes min(L, 2 x active).

After every selection round the metric of survivor 0, the smallest, is
subtracted from every survivor's metric, so the best path holds 0. RATE0 leaves
and the SPC parity penalty add to the metrics without renormalization.

A survivor inherits from its parent: its LLRs, partial sums, leaf state, decided
bits, CRC syndrome, RNTI mask and flag. Flagged slots take part in selection
exactly like unflagged ones.

Every penalty is at most 127 per bit position, and each bit position adds to a
metric at most once per decode (for SPC, i_1 adds and removes its value), so no
metric exceeds N_MAX x 127 = 65,024. The 16-bit metric never saturates, and the
RTL asserts this bound.

10. Distributed CRC
===================

10.1 Information Bit Map
------------------------

The decided information bits of a path are numbered j = 0 to K - 1 in the order
of their positions in u. Bit j is bit c_(PI(j)) of the CRC-attached block c, where
PI is the input-bit interleaver of TS 38.212, section 5.3.1.1, for K: the
entries of the 164-entry pattern that are at least 164 - K, in table order,
each minus 164 - K. c_i = a_i for i < A, and c_(A+k) is CRC bit k for k = 0 to
23.

10.2 Syndrome
-------------

The CRC is CRC24C computed over 24 ones followed by a_0 to a_(A-1), so CRC bit k
is the coefficient of x^(23-k) in the remainder. Each path keeps a 24-bit
syndrome S. At decode start S = SEED(A), the remainder contributed by the 24
ones, which is the XOR of x^m mod g(x) for m = A + 24 to A + 47. When payload bit
a_i is decided as 1, S ^= x^(A + 23 - i) mod g(x). Both are constant tables of
the CRC tables package (m up to 187).

10.3 Checks
-----------

At the end of every leaf, all its information bits are first added to S and
then each CRC bit of the leaf is checked in order of k. The interleaver places
every CRC bit after all payload bits it depends on, so the check does not depend
on where in the leaf a CRC bit falls. For CRC bit k with decided value c and
expected value s = bit (23 - k) of S:

* k < 8: the path is flagged when c differs from s.
* k >= 8 (ue build): r = c XOR s is bit 15 - (k - 8) of the RNTI under test.
  Every RNTI of the path's 4-bit mask whose bit 15 - (k - 8) differs from r is
  cleared from the mask. The path is flagged when its mask becomes empty.
* k >= 8 (scan build): not checked.

At decode start the mask holds the valid bits of the four RNTI registers, so a
decode with no valid RNTI is flagged at its first RNTI bit. A flag is sticky
and is inherited in selection.

10.4 Early Termination
----------------------

When, at the end of a leaf, every active path is flagged, the decode ends and
is counted as an early termination. It reports no detection.

11. Final Choice (ue build)
===========================

After the last leaf, the chosen path is the unflagged active path with the
smallest metric, the lowest slot on a tie. When every path is flagged there is
no detection. The reported RNTI is that of the lowest set bit of the chosen
path's mask. The margin is the smallest metric among the other active slots,
flagged or not, minus the chosen metric, saturated to [-32,768, +32,767]. With
no other active slot the margin is +32,767. The payload is a_i = c_i for
i < A, read from the chosen path's decided bits through PI.

12. Scan Residue (scan build)
=============================

The chosen path is the unflagged active path with the smallest metric, as in
section 11, with only CRC bits 0 to 7 checked. Its recovered RNTI has bit
15 - t equal to c_(A+8+t) XOR bit (15 - t) of S, for t = 0 to 15, with S
complete after the last leaf. The decode is reported when the margin is at
least SCAN_THRESHOLD.

13. Double-Precision Model
==========================

The double-precision model is the plain CA-SCL reference that the accuracy
target is measured against. It walks only RATE0 leaves of any size and
single-bit leaves, which is SC list decoding bit by bit, so its accuracy does
not rest on the fast leaves of section 8. It takes the channel LLRs before
quantization, as real numbers, and combines repetitions by plain addition.
Punctured positions are 0 and shortened positions are +infinity (a large
constant, 1e30). f, g and the metrics are computed in double precision without
saturation or renormalization. Labels, order of rounds, tie rules (compared as
doubles), CRC and final choice are the same as in the fixed-point model. The
margin is reported as a double.

14. Cost Count
==============

The model counts, per decode, the node steps with their cycles (section 7), the
selection rounds, and the leaves of each kind. These counts give the latency
budget of the core. Bingen-SCL Decode Cost at N=512 gives them for every K,
and Bingen-SCL Decoder Core (section 6) gives the RTL's cycles beside them.

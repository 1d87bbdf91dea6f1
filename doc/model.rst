.. ============================================================================
.. model.rst : reference model, command line and vector files
.. ============================================================================

=============================
Bingen-SCL Reference Model
=============================

1. Design
=========

The reference model is written in C and built by ``make model`` into the
command-line program ``model/bng_model``, the shared object
``model/build/libbng_model.so`` for the testbenches and a static library for
the program. It holds the NR polar chain from payload to stream LLRs, the
fixed-point CA-SCL decoder that follows the algorithm document bit for bit,
and the double-precision decoder of section 13 of that document. Both decoders
are one implementation with a fixed-point switch, so they share labels, leaf
rules, round order, tie rules, CRC and final choice. The fixed-point switch
selects the fast-leaf set of the RTL (REP, RATE1 and SPC leaves), and adds the
saturation of g and of rate recovery, the renormalization after each selection
round and the 16-bit margin. Without it the decoder walks RATE0 and single-bit
leaves only, which makes the double-precision decoder plain SC list decoding,
the reference of the accuracy target.

The testbenches call the model through the DPI functions declared in
``model/bng_dpi.h`` and imported by the package ``bng_dpi_pkg``. A job made by
``bng_dpi_job_new`` with a given seed is frame 0 of the vector stream of that
seed, so the same frame can be produced by the command line.

2. Command Line
===============

The commands below are provided. Every command exits with a non-zero status
and a message on a bad option, an invalid job or a damaged vector file.

===========  =================================================================
Command      Function
===========  =================================================================
encode       writes a vector file of random payloads over QPSK and AWGN
decode       decodes a vector file and prints the frames, block errors,
             BLER, detections, false detections and early terminations
bler         encodes and decodes in memory and prints the block errors and
             false detections of both decoders per SNR point
far          decodes noise-only frames against four RNTIs and prints the
             detections and early terminations of both decoders
chain        prints the encoding chain of the cases read from standard input
latency      prints the decode cost table of ``doc/latency.rst``
===========  =================================================================

The options are listed in the next table. The decode, bler and far commands
count frames by the rules of section 6.3.

======================  ============================================================
Option                  Meaning
======================  ============================================================
``--payload A``         payload bits, 12 to 140
``--e E``               rate-matched length, K to 2,048
``--rnti R[,R...]``     RNTI of the frames (encode), or up to four RNTIs to test
                        (decode, default the file RNTI)
``--snr DB[,DB...]``    Es/N0 in dB, one point for encode and far
``--frames F``          frames per SNR point
``--first F0``          first frame index (bler and far), to split a run
``--seed S``            seed of the vector stream
``--noise-only``        all-zero codeword without signal (encode)
``--noiseless``         noiseless LLRs (encode)
``--fixed``             fixed-point decoder (decode)
``--double``            double-precision decoder (decode)
``--list 8``            list size, only 8 is accepted
``--scan``              scan build of the CRC check (decode)
``--dump FILE``         one line per frame: detected, correct, early, RNTI, margin
``--scale X``           quantization scale for trials, default 6
``-o FILE``             output vector file (encode)
======================  ============================================================

3. Channel and Quantization
===========================

3.1 Channel
-----------

Bits 2i and 2i + 1 are sent on the I and Q rails of one QPSK symbol of unit
energy. With the received rail value y and s = Es/N0 as a ratio, the exact LLR
of a bit is llr = 2 sqrt(2) s y, positive for bit 0.

The noise of frame f of seed S comes from xoshiro256** seeded through
splitmix64 with S and f, and normal samples are drawn by the Marsaglia polar
method. The logarithm and the dB conversion are computed by the model itself,
and the library is compiled with ``-ffp-contract=off``, so the vectors do not
depend on the C library or on FMA contraction. The payload bits are the first
A draws of the same stream.

The job flags of the DPI and the encode options change the frame as follows.

=============  =============================================================
Flag           Frame
=============  =============================================================
noiseless      llr = +64 or -64, stream LLR +127 or -127
noise only     all-zero codeword and payload, LLRs of noise alone
saturated      llr = +64 or -64, stream LLR +127 for bit 0 and -128 for bit 1
=============  =============================================================

3.2 Quantization
----------------

The stream LLR is clamp(round(6 llr), -127, +127), with rounding half away
from zero. The scale of 6 was chosen by decoding the same frames at several
scales. At the accuracy cases the 1% BLER point lies between Es/N0 = -11 dB
and -0.7 dB, so one scale has to serve a mean LLR between about 0.16 and 1.7.
A small scale leaves too few of the 31 store levels for the low-SNR cases,
while a large one saturates the 6-bit store and the 8-bit internal LLRs at the
high-SNR cases. The table below gives the frame errors of make scale-table,
3,000 frames (seed 5) per case, fixed point against double precision.

=====  ===================  ===================  ===================
Scale  A=40 E=2048 -12 dB   A=140 E=512 -1.5 dB  A=100 E=1024 -6 dB
=====  ===================  ===================  ===================
2      535 / 292            488 / 460            547 / 466
3      392 / 292            468 / 460            493 / 466
4      362 / 292            456 / 460            470 / 466
5      340 / 292            456 / 460            467 / 466
6      336 / 292            457 / 460            464 / 466
7      309 / 292            468 / 460            476 / 466
8      297 / 292            468 / 460            475 / 466
12     289 / 292            568 / 460            475 / 466
16     312 / 292            786 / 460            537 / 466
=====  ===================  ===================  ===================

Scales below 5 lose at every case, and scales of 12 and above lose at
A = 140, E = 512. From 5 to 8 the counts at A = 140 and A = 100 stay within
12 errors of each other, while at A = 40, E = 2,048 they fall from 340 to
297. Scale 6 is used, and its largest gap at 1% BLER is 0.054 dB
(section 7.1).

4. Vector File Format
=====================

A vector file is a 64-byte header followed by one record per frame. Every
integer is little-endian and every real is an IEEE 754 double, little-endian.
The header is laid out as follows.

======  =====  ==========================================================
Offset  Bytes  Field
======  =====  ==========================================================
0       4      magic, the ASCII characters ``BNGV``
4       4      version, 1
8       4      A
12      4      E
16      4      RNTI of the frames (16 bits used)
20      4      flags: bit 0 noiseless, bit 1 noise only, bit 2 saturated
24      4      number of frames F
28      4      log2 N
32      4      K
36      4      rate-matching mode: 0 repetition, 1 puncturing, 2 shortening
40      8      seed
48      8      Es/N0 in dB (real)
56      8      quantization scale (real)
======  =====  ==========================================================

Each frame record has A + 9E bytes, laid out as follows. The reader rejects a
file whose N, K or mode differs from its own code setup, or whose length does
not match F records.

==============  ========  ================================================
Field           Bytes     Content
==============  ========  ================================================
payload         A         one byte per bit a_0 to a_(A-1), value 0 or 1
stream LLRs     E         signed bytes, stream LLR of e_0 to e_(E-1)
unquantized     8E        reals, exact LLR of e_0 to e_(E-1)
==============  ========  ================================================

The fixed-point decode saturates the stream LLRs to [-31, +31] and runs rate
recovery. The double-precision decode runs its own rate recovery on the
unquantized LLRs.

5. DPI Functions
================

The DPI functions are declared in ``model/bng_dpi.h``. A job, a decode and a
set of counts are handles (chandle) that the testbench frees. An index out of
range aborts the simulation with a message. The functions are listed below.

==============================================  ========================================
Function                                        Returns or does
==============================================  ========================================
``bng_dpi_job_new``                             frame 0 of the vector stream of a seed,
                                                from A, E, RNTI, seed, Es/N0 and the
                                                flags of section 3.1, or null when A, E
                                                or K gives no valid job
``bng_dpi_job_empty``                           a job of A and E whose stored LLRs the
                                                testbench sets
``bng_dpi_job_set_store_llr``                   sets stored LLR i of such a job
``bng_dpi_job_recover``                         runs rate recovery on the stored LLRs of
                                                such a job
``bng_dpi_job_a``, ``_e``, ``_k``               A, E and K
``bng_dpi_job_n_log2``, ``_mode``               log2 N and rate-matching mode
``bng_dpi_job_stream_llr``, ``_store_llr``      stream LLR and stored LLR i
``bng_dpi_job_chan_llr``, ``_frozen``           channel LLR and frozen bit of position i
``bng_dpi_job_payload_bit``, ``_free``          payload bit a_i, and frees the job
``bng_dpi_decode``                              fixed-point decode of a job against the
                                                RNTIs whose bit of a 4-bit mask is set,
                                                in the scan build when its last argument
                                                is 1
``bng_dpi_dec_detected``, ``_early``            verdict and early flag
``bng_dpi_dec_rnti_slot``, ``_rnti``            RNTI slot and RNTI
``bng_dpi_dec_margin``, ``_chosen_slot``        margin and chosen slot
``bng_dpi_dec_payload_bit``                     payload bit a_i of a detection
``bng_dpi_dec_rounds``, ``_walk_rounds``        selection rounds, and the rounds of the
                                                walk carried on past an early end to its
                                                last leaf
``bng_dpi_dec_round_metric``, ``_parent``       metric and parent of a slot after round
                                                r, after renormalization
``bng_dpi_dec_round_choice``, ``_active``       choice of a slot in round r, and the
                                                active slots after it
``bng_dpi_dec_final_active``, ``_decided``      active slots at the end, and information
                                                bits decided, K unless the decode ended
                                                early
``bng_dpi_dec_final_metric``, ``_flag``         final metric and flag of a slot
``bng_dpi_dec_final_mask``, ``_ubit``           final RNTI mask of a slot, and its
                                                decided bit j
``bng_dpi_dec_node_steps``, ``_step_cycles``    node steps and their cycles (Bingen-SCL
                                                Algorithm, section 14)
``bng_dpi_dec_leaves``, ``_leaves_kind``        leaves, and leaves of one kind (0 RATE0,
                                                1 single bit, 2 REP, 3 RATE1, 4 SPC)
``bng_dpi_dec_leaf_size_max``                   size of the largest leaf of one kind, 0
                                                when there is none
``bng_dpi_dec_crc_bits_ux``                     CRC bits whose u and x differ on slot 0
                                                at the end of their leaf
``bng_dpi_dec_free``                            frees the decode
``bng_dpi_counts_new``, ``_free``               empty counts, and frees them
``bng_dpi_counts_add``                          adds one decode outcome (section 6.3)
``bng_dpi_counts_frames``, ``_block_errors``    frames and block errors (section 6.3)
``bng_dpi_counts_detections``, ``_early_ends``  detections and early ends
``bng_dpi_counts_false_detections``             false detections
==============================================  ========================================

A decode without detection reads -1 as chosen slot and RNTI slot, and a
payload bit of such a decode aborts. In the scan build a decode counts as
detected when an unflagged path is left, the RNTI read is the one recovered
from the residue, the RNTI slot is -1, and the SCAN_THRESHOLD comparison is
left to the caller.

The round functions accept every round below the walk rounds, so a testbench
can follow the rounds that a lagging CRC check lets the walk make after an
early end. Those rounds come from a second decode that ignores the early end,
and they continue the first decode's trace exactly, because flags never change
a selection.

bng_dpi_counts_add takes A, the noise-only flag, the sent RNTI and payload,
the detected and early flags, and the seen RNTI and payload. Each payload is
a ``bit [139:0]`` with a_i in bit i, and bits at and above A are ignored.

6. Checks
=========

6.1 Targets
-----------

The checks are make targets of ``model/model.mk``. The ones in ``make test``
are listed below with their run time on this machine.

===================  ==============================================================  ====
Target               Check                                                           Time
===================  ==============================================================  ====
test-model-tables    model tables equal the RTL packages and their generator output  1 s
test-dpi             Verilator testbench links the package, decodes and counts one   14 s
                     job
test-chain           C chain equals py3gpp for 4,035 (A, E) cases                    26 s
test-noiseless       py3gpp vectors at every A and five E, fixed and double,         28 s
                     RNTI in slot 2, must all be detected
test-scl             second decoder in Python against the model, 72 decodes:         10 s
                     round trace (also past an early end), final state, costs,
                     largest leaves and verdict
test-peer            py3gpp SC beside the double model, three N=512 cases            20 s
test-far-model       20,000 noise-only decodes at A=140 and A=40, at most 1 each     21 s
test-bler-short      1,000 frames at two points of two cases, fixed near double      3 s
===================  ==============================================================  ====

The chain cases cover every A from 12 to 140 at E values on both sides of the
puncturing and shortening choice (16K = 7E), of both N rules (8E = 9 x 2^(c-1)
and 16K = 9E), of 4E = 3N, where the ceiling of the puncturing prefix matters,
and at repetition up to E = 2,048. The check compares N, mode, the
CRC-attached block, the frozen set, the codeword and the rate-matched bits.

The full runs are outside ``make test``. ``make bler`` runs the nine accuracy
cases at 20,000 frames per point on both models and on the RTL. It fails when
the fixed-point model or the RTL is more than 0.25 dB from the
double-precision model at 1% BLER, or when the points of a case do not bracket
1%. ``make far`` runs 200,000 noise-only decodes per case against the RNTIs
0x4601, 0x1234, 0xC001 and 0xFFF0 and fails above 2 detections in any column.
RTL_FRAMES and RTL_FAR_FRAMES set the frames of the RTL column (0 leaves it
out), and a gap from fewer than 20,000 RTL frames per point is printed but not
judged.

The RTL column runs the vectors test of the core testbench (tb_core, built
without coverage under ``$(BUILD)/stats``), because the top-level testbench
is too slow for 900,000 decodes. The frames of each point are written by the
encode command, split over STATS_JOBS processes and decoded by the core
against the model's RNTI table, the transmitted RNTI alone for ``make bler``
and the four RNTIs above for ``make far``. Every decode is compared bit for
bit with the fixed-point model, and the run fails unless each point's frame,
block-error, detection and early-end totals equal the fixed-point model's.
Each point is saved under ``$(BUILD)/model/vectors`` when it ends, so a run
that is stopped continues from the saved points of the same sources. Ingress
saturation and rate recovery, which the core testbench leaves out, are checked
against the model by test-ratrec and by every top-level occasion test.

``make latency-table`` rewrites ``doc/latency.rst`` and ``make scale-table``
prints the scale trials of section 3.2.

6.2 Reference Split
-------------------

The table below gives, for each step of the chain, whether the check uses
py3gpp 0.6.0 or lines of its own written from TS 38.212.

========================================  ====================================================
Step                                      Reference in the checks
========================================  ====================================================
CRC24C, 24 ones and RNTI mask             py3gpp nrCRCEncode over 24 ones and the payload
N and rate-matching mode                  own lines, TS 38.212, sections 5.3.1 and 5.4.1.2
frozen set without exclusions             py3gpp generate_5g_ranking inside nrPolarEncode
frozen set with puncturing or shortening  own lines on the py3gpp reliability sequence,
                                          handed to nrPolarEncode in place of its ranking
input-bit interleaving, encoding          py3gpp nrPolarEncode with iil at n_max = log2 N
sub-block interleaver                     py3gpp subblock_interleaving
repetition                                py3gpp nrRateMatchPolar
puncturing and shortening                 own lines, bit selection of section 5.4.1.2
peer decoder                              py3gpp nrRateRecoverPolar (repetitions added) and
                                          nrPolarDecode (SC, N = 512)
fixed-point CA-SCL decoder                own lines of ``dv/py/check_scl.py`` from the algorithm
                                          document, compared through the DPI functions
========================================  ====================================================

The reliability sequence, sub-block pattern and input-bit interleaver pattern
of the model are written by ``model/gen_tables.py`` from py3gpp, and the CRC
tables by the same script with the functions that write the RTL CRC package
(``rtl/gen/gen_crc_tables.py``). The chain check
therefore does not test these three tables independently of py3gpp.
test-model-tables compares them with the hand-written RTL packages.

6.3 Frame Counts
----------------

A decoded frame is correct when it is detected with the transmitted RNTI and
payload. Every other frame is a block error, and a block error with a
detection is also a false detection. A noise-only frame carries no candidate,
so it is a block error whatever the decode reports. An early-terminated decode
reports no detection and counts as a missed one. The table below gives the
counts that each outcome adds to.

=======================================================  ===========  ===============  =========
Outcome                                                  Block error  False detection  Detection
=======================================================  ===========  ===============  =========
detection with the transmitted RNTI and payload          no           no               yes
no detection, or an early-terminated decode              yes          no               no
detection with the transmitted RNTI and a wrong payload  yes          yes              yes
detection with another RNTI of the table                 yes          yes              yes
detection on a noise-only frame                          yes          yes              yes
no detection on a noise-only frame                       yes          no               no
=======================================================  ===========  ===============  =========

The model counts every frame of the decode, bler and far commands in
``bng_count_frame``, and the core testbench counts the RTL column of
``make bler`` and ``make far`` in ``core_case::count``. Both runs fail unless
the RTL column gives the fixed-point model's frames, block errors, detections
and early ends on the same frames. The count test of test-core passes one
outcome of each row through both functions (Bingen-SCL Test Plan, section 4).

7. Results
==========

The results below were measured with the fixed-point scale of 6. The
fixed-point decoder walks the fast leaves and the double-precision decoder
plain SC leaves.

7.1 BLER
--------

The table gives the Es/N0 at 1% BLER of ``make bler VARIANT=ue`` (20,000
frames at each of five points, seed 3, on the RTL and both models), by
log-linear interpolation between the two points that bracket 1%. Every case
is bracketed by its five points in all three columns. Es/N0 values and gaps
are in dB, and the gap is that of the RTL to the double-precision model.

=====  =====  ========  ========  =========  ======  ======
A      E      RTL       Fixed     Double     Gap     Target
=====  =====  ========  ========  =========  ======  ======
40     512    -5.084    -5.084    -5.112     0.028   0.25
40     1024   -8.064    -8.064    -8.089     0.025   0.25
40     2048   -11.093   -11.093   -11.133    0.039   0.25
100    512    -2.107    -2.107    -2.110     0.003   0.25
100    1024   -5.090    -5.090    -5.091     0.001   0.25
100    2048   -8.068    -8.068    -8.121     0.054   0.25
140    512    -0.677    -0.677    -0.673     -0.004  0.25
140    1024   -3.695    -3.695    -3.707     0.011   0.25
140    2048   -6.711    -6.711    -6.725     0.014   0.25
=====  =====  ========  ========  =========  ======  ======

Every RTL decode was bit exact, and every RTL count equal to the fixed-point
model's. The run was made at commit 09543f7. The RTL has since changed only
by the type move in bng_pkg, bng_sc_order, bng_crc_paths and bng_sc_leaf,
which was shown equal to it outside the tree (README, section 6, "House-style
proofs outside the tree"); the RTL rows were not run again after it. The model
columns are the same in a run of ``make bler RTL_FRAMES=0``, which took 12.4
minutes with two worker processes (``STATS_JOBS=2``).

7.2 False Alarms
----------------

The table gives the detections of ``make far VARIANT=ue`` (200,000
noise-only decodes per case at Es/N0 = -4 dB against the RNTIs 0x4601,
0x1234, 0xC001 and 0xFFF0), made with the run of section 7.1.

=====  =====  =======  =============  ===============  ================  =====
A      E      Decodes  RTL detection  Fixed detection  Double detection  Limit
=====  =====  =======  =============  ===============  ================  =====
140    1024   200,000  0              0                0                 2
40     1024   200,000  0              0                0                 2
=====  =====  =======  =============  ===============  ================  =====

Every one of these decodes ended early in the models. The model columns are
the same in a run of ``make far RTL_FAR_FRAMES=0``, which took 2.9 minutes
with two worker processes.

The two runs took 70 minutes of wall time: ``make bler`` 55 s for the models
and 2,815 s for the 900,000 RTL frames, and ``make far`` 26 s for the models
and 1,266 s for the 400,000 RTL decodes. They ran at low priority on eight
processors and, from the middle of ``make bler`` on, on six, while a CI run
and other builds used the rest.

7.3 Floating-Point Peer
-----------------------

The table gives the frames of ``test-peer`` (200 per case, seed 21) by outcome
of py3gpp SC and the double-precision SCL model.

=============  ======  ==========  ==========  =======  ========
Case           Frames  Both right  Both wrong  SC only  SCL only
=============  ======  ==========  ==========  =======  ========
A=40 E=512     200     187         0           0        13
A=40 E=1024    200     185         1           0        14
A=100 E=1024   200     167         2           0        31
=============  ======  ==========  ==========  =======  ========

The cases run at -4.5, -7.5 and -5.0 dB. The check fails when fewer than 90%
of the frames that SC decodes are also decoded by the SCL model.

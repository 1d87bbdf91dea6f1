.. ============================================================================
.. testplan.rst : tests of the block and the cases still to be written
.. ============================================================================

=========================
Bingen-SCL Test Plan
=========================

1. Approach
===========

Expected values come from the C reference model over DPI, never from the
design. The model and the tests are written from the specification. Every test
is self-checking, runs on a fixed seed from a random initial state with
assertions on, and applies back-pressure on every interface it drives. The
core is tested alone because it is the hardest unit, rate recovery and the
selection network have their own benches, and everything else is tested at the
top level.

2. Tests in make test
=====================

The table below lists the test targets run by make test.

======================  ===========================================================
Target                  Content
======================  ===========================================================
test-tables             package tables against py3gpp, CRC tables regenerated
test-model-tables       model tables against the RTL packages
test-chain              C encoding chain bit for bit against py3gpp, every A, E on
                        each side of every N and mode boundary
test-noiseless          noiseless detection at every A, fixed and double model
test-scl                model against an independent Python decoder, every round
test-peer               double model against py3gpp's SC decoder on a sample
test-far-model          20,000 noise-only decodes at A = 140 and A = 40
test-bler-short         fixed and double model agree on a short accuracy run
test-dpi                the DPI library loads and decodes in Verilator
test-core               core bit exact against the model: random, corners,
                        noiseless at every A, early termination, back-to-back
                        jobs, reset in mid-decode
test-list-sort          selection network against a reference selection, ties,
                        flagged paths competing
test-ratrec             ingress and rate recovery against the model, ingress
                        error cases, reset with the source sending
test-ratrec-cycles      every job within E/8 + 16 cycles
test-top                37 top-level tests: occasions, ownership, abandonment,
                        ring, AXI errors, resets, the second-review cases and the
                        occasion latency
======================  ===========================================================

3. Planned Cases
================

The cases below wait for parts that are not built yet. Each rule is already in
the specification.

==========================================  ====================================
Case                                        Waits for
==========================================  ====================================
CRC bits inside REP, RATE1 and SPC leaves,  fast leaves (FAST_LEAVES = 1)
bit exact at A = 40 and A = 140
two cores completing in the same cycle,     second core
core 0's record first
scan occasion of more than 96 jobs on a     scan build
135-CCE CORESET, SCAN_LIMIT and the first
position not searched in the end record,
then a reuse GO with SCAN_START at that
position searching the rest
scan residue RNTI and SCAN_THRESHOLD        scan build
cover points and 90% line and branch        coverage run, once every unit runs
coverage                                    at the top level
formal proofs of ordering and ownership     formal run
==========================================  ====================================

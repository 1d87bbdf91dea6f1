.. ============================================================================
.. units.rst : unit boundaries, signals and ownership
.. ============================================================================

===========================
Bingen-SCL Unit Interfaces
===========================

1. Structure
============

bng_top contains the reset synchronizer and the units below, connected by name.
Types come from bng_pkg. Every valid/ready pair follows the AXI rule: a source
holds valid and its payload stable until ready is seen, and ready may depend on
valid. Every unit is reset by the synchronized reset and holds its handshakes
idle in reset.

The table below lists the units and the state each one owns.

================  ==============================================================
Unit              State owned
================  ==============================================================
bng_regs          live registers, IRQ status and enable, counters, CTRL.HALT
bng_ingress       CCE store (two one-port RAMs), fill state, valid flags, fill
                  lengths, fill-done flags
bng_sched         pending, running and cancelled occasion sets, occasion number,
                  buffer ownership, job enumeration and covered masks, core
                  credits, end-record sequencing
bng_ratrec        one job in progress, its combining buffer and frozen-set builder
bng_core (x2)     two channel buffers with their frozen masks, node labels and
                  job descriptors, the SC datapath, list, CRC state and the
                  result register
bng_dma           result FIFO, record formatter, AXI write master, ring pointers
================  ==============================================================

The units are built from the sub-units below. bng_pkg holds the shared types
and sizes, bng_tables_pkg the reliability sequence and interleaver patterns,
and bng_crc_pkg with the generated bng_crc_tables_pkg the CRC tables.

================  ==============================================================
Unit              Sub-units
================  ==============================================================
bng_top           bng_reset_sync
bng_ingress       bng_ram_sp (one per CCE store buffer)
bng_sched         bng_sched_endq, and bng_sched_enum (ue) or bng_sched_scan
                  (scan)
bng_ratrec        bng_ratrec_code, bng_ratrec_combine, bng_ratrec_deint,
                  bng_ratrec_frozen
bng_core          bng_chanbuf (bng_chanbuf_llr, bng_chanbuf_setup with
                  bng_sc_label), bng_sc (bng_sc_ctrl, bng_sc_lanes with
                  bng_sc_lane_copy and bng_sc_lane_fg, bng_sc_leaf with
                  bng_sc_reduce (bng_sc_reduce_path per path) and
                  bng_sc_order), bng_list (bng_list_sort, bng_psum with
                  bng_psum_slot per path), bng_crc (bng_crc_queue, bng_crc_table,
                  bng_crc_paths), and bng_rntirec in the scan build
bng_dma           bng_dma_format, bng_fifo
================  ==============================================================

2. Register File to Scheduler
=============================

The register file decodes GO and CTRL and passes them as one-cycle pulses,
together with the live configuration. bng_top registers the pulses once on
their way to the scheduler, to keep the APB decode out of the scheduler's start
path. The scheduler copies the configuration in the cycle of the registered
pulse, which is the cycle after the write, when the live registers cannot yet
have changed.

==================  =========  ==============================================
Signal              Dir        Meaning
==================  =========  ==============================================
go_i                regs>sch   GO written and accepted (one cycle)
go_buffer_i         regs>sch   GO.BUFFER of that write
go_reuse_i          regs>sch   GO.REUSE of that write
live_cfg_i          regs>sch   occ_config_t, the live registers
abort_i             regs>sch   CTRL.ABORT written with 1 (one cycle)
discard_i[1:0]      regs>sch   CTRL.DISCARDn written with 1 (one cycle),
                               also releases a held buffer
go_full_o           sch>regs   a GO now would be refused (registered level)
occasion_o          sch>regs   number of the last accepted GO
busy_o, pending_o   sch>regs   STATUS.BUSY and STATUS.PENDING
owned_o[1:0]        sch>regs   STATUS.OWNEDn (same signal as to ingress),
                               including a buffer held after SCAN_LIMIT
skipped_inc_o       sch>regs   jobs skipped (11 bits), added when an end
                               record is accepted by the DMA
==================  =========  ==============================================

The register file raises PSLVERR on a GO write while go_full_o is high and does
not pulse go_i. go_full_o is high when seven occasions are open (accepted, with
the end record not yet queued), or when a GO is pending and END_QUEUE_DEPTH
cancelled end records already wait, so that a GO would need a fifth. It is
registered from the next state, like occasion_o, pending_o, busy_o and owned_o,
so each of them shows a go_i, abort_i or discard_i from the following cycle.
go_i comes one cycle after the access phase of its write, and APB places the
next access phase two cycles after that access phase at the earliest, so the
next GO is judged with the first one counted.

An occasion start is decided one cycle before it takes effect (section 3). A
go_i or abort_i in the deciding cycle prevents the start, as for a pending
occasion that cannot yet start. In the cycle the start takes effect the
occasion is treated as started. A go_i then becomes the next pending GO. An
abort_i applies to the new occasion. The occasion it replaces is reported as
abandoned only, and the new occasion is stopped in the next cycle, before it
issues a job, with ABORTED set when it had jobs to issue.

In the scan build owned_o also covers a buffer held after its occasion ended
with SCAN_LIMIT. The hold ends when an occasion starts on the buffer, on
discard_i for it, or while a GO without reuse for it is pending (Bingen-SCL
Interface, section 5.4).

3. Ingress and Scheduler
========================

Ingress owns the valid flag and the accepted length of each buffer. The
scheduler owns buffer ownership. A buffer is owned while an occasion is issuing
jobs from it, while rate recovery holds a job that reads it, whichever occasion
the job belongs to, or while it is held after SCAN_LIMIT (section 2).

=====================  =========  ============================================
Signal                 Dir        Meaning
=====================  =========  ============================================
owned_i[1:0]           sch>ing    buffer owned (registered level)
valid_clear_i[1:0]     sch>ing    consume valid (start decided, or DISCARD)
valid_o[1:0]           ing>sch    TLAST seen and not consumed
filling_o[1:0]         ing>sch    a fill is in progress (registered)
fill_start_o[1:0]      ing>sch    a marked beat for the buffer is accepted in
                                  this cycle (combinational from TVALID)
fill_len_o[1:0][14:0]  ing>sch    LLRs accepted by the last fill, 0 to 16,384
fill_done_o[1:0]       ing>regs   STATUS.FILL_DONEn
overflow_o             ing>regs   one-cycle pulse, LLRs past 16,384 dropped
dropped_o              ing>regs   one-cycle pulse per dropped beat
abandoned_o            ing>regs   one-cycle pulse per unfinished fill discarded
=====================  =========  ============================================

A marked beat for buffer b is accepted only when b is neither owned nor valid.
The scheduler decides an occasion start on b in one cycle, and the occasion
starts in the next. The start is decided only when b is not filling and no
marked beat for b is accepted in the deciding cycle. The decision consumes the
valid flag of b, and owned_i for b is set from the next cycle, so no marked
beat for b can be accepted before the start takes effect. A fill and an
occasion start therefore never meet on one buffer. In the scheduler,
fill_start_o reaches the start decision and, through it, valid_clear_o, which
returns to the valid flags of bng_ingress in the same cycle. It has no path to
the job pipeline or the end-record queue. valid_clear_i for a buffer that is filling is
ignored.

STATUS.VALIDn, STATUS.OWNEDn and STATUS.PENDING change in the same cycles as
they would if the occasion started in the deciding cycle. The first job of the
occasion, and every record that follows from it, come one cycle after the
decision.

4. CCE Store Read Port
======================

The CCE store sits in bng_ingress. Rate recovery reads it through one port. The
read address is a word address (8 LLRs, STORE_ADDR_W bits) and data returns one
cycle after the request.

=================  =========  ===========================================
Signal             Dir        Meaning
=================  =========  ===========================================
store_rd_i         rr>ing     read request
store_rd_buffer_i  rr>ing     buffer read
store_rd_addr_i    rr>ing     word address
store_rd_data_o    ing>rr     store_word_t, LLR j of the word in bits
                              6j+5 to 6j
=================  =========  ===========================================

A read of a buffer that ingress is filling is an assertion failure in ingress.

5. Scheduler to Rate Recovery
=============================

The scheduler issues one job_t at a time on a valid/ready pair. Rate recovery
reports which buffers its accepted jobs still read.

=================  =========  ============================================
Signal             Dir        Meaning
=================  =========  ============================================
job_valid_o        sch>rr     job offered
job_o              sch>rr     job_t, with core and buffer chosen
job_ready_i        rr>sch     job accepted
rr_reading_i[1:0]  rr>sch     rate recovery holds a job that reads the
                              buffer, from the cycle after acceptance until
                              its last store read has returned
rr_idle_i          rr>sch     no job accepted and unfinished
=================  =========  ============================================

Rate recovery holds one job in code set-up besides the job it reads from the
CCE store. A job offered while set-up is occupied is accepted in the cycle the
job ahead of it starts reading the store, which is two cycles before that
job's load_start_o, so set-up of the next job always overlaps the current
read.

The scheduler holds a credit count per core, two at reset, one per free channel
buffer. It decrements the count when it issues a job for that core and
increments it on the core's chan_release_o. A job is issued for a core only
while its count is above zero, so rate recovery never waits for a channel
buffer. Jobs of the next occasion are issued only after the previous occasion's
end record has been queued.

6. Rate Recovery to Core
========================

Rate recovery writes into the free channel buffer of the job's core. The core
chooses which of its two buffers is loaded. load_start_o carries the job
descriptor and code parameters, which the core keeps with the buffer.
load_done_o carries the frozen mask, and the core then builds the node
labels. The three strobes go to the core named in job.core only.

A channel word holds CHAN_LLRS (16) channel LLRs. Rate recovery writes each
word as soon as every LLR in it is final, so words arrive in no fixed order and
most of them are written while the job is still being read from the CCE store.
The signals are listed below.

===================  =========  ============================================
Signal               Dir        Meaning
===================  =========  ============================================
load_start_o[c]      rr>core    first cycle of a job for core c
load_job_o           rr>core    core_job_t, valid with load_start_o
chan_we_o[c]         rr>core    write one word of 16 channel LLRs
chan_addr_o          rr>core    word address, positions 16a to 16a+15
chan_data_o          rr>core    chan_word_t, LLR of position 16a+j in lane j
load_done_o[c]       rr>core    last cycle of the job, every word written
frozen_o[511:0]      rr>core    frozen mask, bit i for position i (valid with
                                load_done_o)
===================  =========  ============================================

Every word below N/16 is written exactly once, in any order, from the
load_start_o cycle to the load_done_o cycle. The first word may share the
load_start_o cycle and the last word the load_done_o cycle. Words at or above
N/16 are not written and not read. load_start_o and load_done_o never fall in
the same cycle, so a core always sees one job's load_done_o before the next
job's load_start_o.

A job takes at most E/8 + 16 cycles. This holds for the latency from job
acceptance to load_done_o when rate recovery is otherwise idle, and for the
interval between load_done_o pulses of jobs issued back to back.

7. Core to DMA and Scheduler
============================

Each core hands one core_result_t per job, detected or not, on a valid/ready
pair to the DMA. The scheduler observes the same handshake to count reports.

===================  ==========  ==========================================
Signal               Dir         Meaning
===================  ==========  ==========================================
result_valid_o       core>dma    result offered
result_o             core>dma    core_result_t
result_ready_i       dma>core    result accepted
chan_release_o       core>sch    a channel buffer became free (one cycle)
===================  ==========  ==========================================

The channel buffer is released when the result is latched into the result
register, so the next job can be loaded, and decoded, while the payload is read
out and the result waits for the DMA. If the result register is still occupied
when the next decode reaches its final choice, that decode waits there. A core
whose result cannot leave therefore stalls, and no result is overwritten.

8. Scheduler to DMA
===================

The scheduler queues one end_info_t per accepted GO, in GO order, on a
valid/ready pair (end_valid_o, end_o, end_ready_i). The DMA accepts core 0's
result first, then core 1's, then an end record, one per cycle, so an end
record queued after its occasion's last result is written after it. An
assertion in bng_dma (CoreZeroQueuedFirst) checks in every simulation that no
record of core 1 enters the result FIFO while core 0 offers a result.

9. DMA and Register File
========================

The table below lists the signals between the DMA and the register file.

=====================  ==========  =========================================
Signal                 Dir         Meaning
=====================  ==========  =========================================
ring_base_i            regs>dma    RING_BASE, bits 31 to 6
ring_size_i            regs>dma    RING_SIZE, slots
ring_rd_i              regs>dma    RING_RD, index and wrap bit
ring_watermark_i       regs>dma    RING_WATERMARK
ring_reset_i           regs>dma    RING_BASE or RING_SIZE written (pulse)
halt_i                 regs>dma    CTRL.HALT
ring_wr_o              dma>regs    RING_WR, index and wrap bit
ring_full_o            dma>regs    STATUS.RING_FULL
watermark_o            dma>regs    unread records >= RING_WATERMARK, and
                                   RING_WATERMARK not 0, registered one
                                   cycle after the unread count
axi_idle_o             dma>regs    STATUS.AXI_IDLE
dma_idle_o             dma>regs    FIFO empty and no record in progress
occ_done_o             dma>regs    end record's write response (pulse)
axi_error_o            dma>regs    error write response (pulse)
count_o                dma>regs    count_inc_t, decode, early, detection
=====================  ==========  =========================================

10. Inside the Core
===================

The core wrapper bng_core instantiates the channel double buffer
(bng_chanbuf), bng_sc, bng_list and bng_crc, and in the scan build
bng_rntirec between bng_crc and the core's result port. bng_chanbuf holds per
buffer the 512 channel LLRs, the frozen mask, the 1,023 node labels (built by
bng_sc_label after load_done) and the core_job_t. Section 10.4 gives its
sub-units.

bng_chanbuf presents the buffer being decoded to the datapath as a flat view:

================  =============  ========================================
Signal            Dir            Meaning
================  =============  ========================================
dec_ready_o       chanbuf>sc     a loaded buffer is ready to decode
dec_start_i       sc>chanbuf     decode of that buffer starts
dec_llr_o         chanbuf>sc     512 channel LLRs (llr_t)
dec_frozen_o      chanbuf>sc     512-bit frozen mask
dec_labels_o      chanbuf>sc     1,023 node labels (node_label_e), heap order
dec_job_o         chanbuf>all    core_job_t of the buffer being decoded
dec_release_i     crc>chanbuf    result latched, buffer free
================  =============  ========================================

bng_sc walks the tree and sends each list operation to bng_list as a list_req_t
on a valid/ready pair. bng_list applies it and broadcasts sel_bcast_t in the
cycle the new slot order takes effect. bng_sc's pointer tables and partial sums
in bng_list, and bng_crc's syndromes, masks, flags and decided bits, all move
through that broadcast in the same cycle. At the end of every leaf with
information bits bng_sc sends leaf_info_t to bng_crc (leaf_valid), with u given
per slot in the new order. When the broadcast and leaf_info_t arrive in the
same cycle the permutation applies first. bng_crc answers, in the cycle after,
with all_flagged, and bng_sc ends the walk early when it is set. After the last
leaf bng_sc pulses dec_end with the final metrics valid, and bng_crc makes the
final choice and latches the result register. bng_list exposes metrics_o
(L metrics) and active_o to bng_crc.

The selection network bng_list_sort takes 2L candidates, (metric, valid) at
index 2p + c for parent p and choice c, and after two cycles gives L
survivors (metric, source index, valid) sorted by (metric, index), so the tie
rule is the index order. It accepts a new set every cycle.

10.1 Core Ports
---------------

bng_core has the parameters Build (build_e) and CoreId, and the ports below in
addition to clk_i and rst_ni.

=================  ===  ===================================================
Port               Dir  Meaning
=================  ===  ===================================================
load_start_i       in   section 6, load_start_o of this core
load_job_i         in   core_job_t
chan_we_i          in   channel word write
chan_addr_i        in   word address
chan_data_i        in   chan_word_t
load_done_i        in   last cycle of the load
frozen_i           in   512-bit frozen mask
result_valid_o     out  section 7
result_o           out  core_result_t
result_ready_i     in   section 7
chan_release_o     out  section 7
busy_o             out  a decode is in progress
trace_valid_o      out  a selection broadcast takes effect (debug)
trace_sel_o        out  sel_bcast_t of that broadcast
trace_metrics_o    out  the L metrics after renormalization, in new slots
=================  ===  ===================================================

The trace ports carry no function. The testbench compares them with the
model's round trace, and synthesis removes them when left open.

10.2 bng_crc Ports
------------------

The ports below, besides clk_i and rst_ni, connect bng_crc to bng_sc,
bng_list, bng_chanbuf and, in the scan build, bng_rntirec.

=================  ===  ===================================================
Port               Dir  Meaning
=================  ===  ===================================================
dec_start_i        in   decode starts, seed syndromes and masks from dec_job_i
dec_job_i          in   core_job_t of the decode
sel_valid_i        in   selection broadcast takes effect
sel_i              in   sel_bcast_t
leaf_valid_i       in   a leaf with information bits ended
leaf_i             in   leaf_info_t
flag_valid_o       out  the checks of one leaf are finished
all_flagged_o      out  with flag_valid_o, every active slot was flagged at
                        the end of some leaf of this decode
dec_end_i          in   walk finished (normally or early), metrics final
early_i            in   with dec_end_i, the walk ended early
metrics_i          in   L metrics from bng_list
active_i           in   active slots from bng_list
final_wait_o       out  result not latched yet, dec_end_i must wait
dec_release_o      out  result latched, channel buffer free
result_valid_o     out  section 7
result_o           out  core_result_t
residue_o          out  crc_residue_t of the chosen path, valid with
                        result_valid_o, 0 in the ue build
result_ready_i     in   section 7
=================  ===  ===================================================

bng_crc checks a leaf's information bits some cycles after leaf_valid_i,
behind a queue that keeps the leaves in their order. The broadcasts that come
between two leaves are applied, in their order, before the later leaf's bits.
flag_valid_o is given once for every leaf_valid_i, in leaf order, from one to
CRC_LAG_MAX (13) cycles after it, so the walk makes at most CRC_LAG_ROUNDS (8)
selection rounds after the leaf whose checks flag every active path. They are
the rounds of the walk carried on as if no path were flagged, and the trace
ports show them like any other round. A RATE0 leaf makes no broadcast.
flag_valid_o comes in the cycle after leaf_valid_i when no earlier leaf is
still being checked and the leaf's bits fall in one chunk of the interleaver
table, which always holds for a single-bit or REP leaf that finds bng_crc
idle. all_flagged_o is low from reset until a decode flags every active path,
and low from the cycle after dec_start_i until the decode it starts flags every
active path. It stays set for the rest of the decode once it is set, and
bng_sc ends the walk when it sees it with flag_valid_o. Selections made by the
walk after the leaf that flagged every path have no effect on the result. The
early flag of the result is bng_crc's own finding that every active path was
flagged at the end of some leaf, so it is the same whether the walk stopped
early or not. early_i implies that finding, but not the reverse, because a
last leaf that flags every path gives the finding with early_i low.

The depth of the queue rests on the spacing of the leaves. A leaf with b
information bits must come at least 2 max(1, min(7, b)) cycles after the
previous leaf, and the first leaf at least two cycles after dec_start_i. The
selection rounds give this spacing when leaf_valid_i comes with a leaf's last
broadcast. Such a leaf has max(1, min(7, b)) rounds, each broadcast at least
two cycles after the one before, and its first round needs LLRs that depend on
the previous leaf. An assertion checks the spacing.

bng_sc holds dec_end_i (and early_i) high until final_wait_o is low, and at
least four cycles. final_wait_o is low only in the cycle the result is latched.
That cycle comes after every queued leaf has been checked, after a three-cycle
ranking of the final metrics, and once the result register is free. Every
selection round belongs to a leaf with information bits, so no broadcast is
left to apply after the last such leaf, which an assertion checks when no
early termination was found. dec_start_i comes only when bng_crc is idle.

10.3 bng_sc and bng_list Ports
------------------------------

bng_sc and bng_list exchange list operations and partial sums over the ports
below. Partial sums x and information bits u are always given in the new slot
order of the broadcast they come with.

====================  =======  ==============================================
Port of bng_sc        Dir      Meaning
====================  =======  ==============================================
dec_ready_i           in       a loaded buffer is ready
dec_start_o           out      decode starts (also to bng_list and bng_crc)
dec_n_log2_i          in       code length of the job
dec_llr_i             in       channel LLRs, N_MAX x llr_t
dec_labels_i          in       node labels, heap order of the job's own tree
list_req_valid_o      out      list operation offered
list_req_o            out      list_req_t
list_req_ready_i      in       list operation accepted
sel_valid_i, sel_i    in       selection broadcast
active_i              in       active slots
psum_we_o             out      write a leaf's x into the partial sums
psum_leaf_log_o       out      log2 of the leaf size
psum_level_o          out      stage of the first left-child ancestor
psum_x_o              out      x per slot, 32 bits
psum_rd_stage_o       out      partial-sum stage read for a g step
psum_rd_chunk_o       out      64-bit chunk of that stage
psum_rd_i             in       64 partial-sum bits per slot
leaf_valid_o, leaf_o  out      to bng_crc (section 10.2)
flag_valid_i          in       from bng_crc
all_flagged_i         in       from bng_crc
dec_end_o, early_o    out      to bng_crc
final_wait_i          in       from bng_crc
busy_o                out      a decode is in progress
====================  =======  ==============================================

bng_list has the mirror ports, plus metrics_o, active_o and the trace outputs
of bng_core, which are registered one cycle after the broadcast. A SELECT
operation is accepted, and its broadcast follows two cycles later.

A list operation is either unchained or chained (list_req_t.chain). An
unchained operation gives slot p its deltas in entry p and is accepted only
while no selection round is in flight, which is from the cycle after a
broadcast on. A chained operation is a SELECT whose deltas are given per
source candidate of the round in flight: survivor i of that round, with parent
p and choice c, takes entry 2p + c as its own deltas. bng_list accepts a
chained operation only in the broadcast cycle of the round it follows, and
forms its candidates from the survivors' metrics in that cycle. Rounds that
are chained to each other therefore issue every second cycle. bng_sc forms a
chained operation in the cycle after the round it follows is accepted, so it
is offered in that round's broadcast cycle and taken there, and it never
waits. In an unchained operation the entries of inactive slots are zero. In a
chained operation the entries of inactive parents are zero, and the entries of
candidates that do not survive are ignored. leaf_o.last is not set when the
final leaf is RATE0, and bng_crc takes the end of the decode from dec_end_i.

10.4 Channel Buffer Sub-units
-----------------------------

bng_chanbuf keeps the job descriptors, the buffer states and the load, label
and decode pointers. The stores of both buffers are placed in the two
sub-units in the table below.

=================  ==========================================================
Sub-unit           Content
=================  ==========================================================
bng_chanbuf_llr    the 512 channel LLRs of each buffer
bng_chanbuf_setup  the frozen mask and the 1,023 node labels of each buffer,
                   and the labeler bng_sc_label
=================  ==========================================================

Neither sub-unit has a handshake or control state of its own. Every write
goes to the buffer index given with it, and the decode view shows the buffer
named by dec_buf_i in the same cycle. The ports below, besides clk_i and
rst_ni, connect them to bng_chanbuf.

==============  ===  =====  ===================================================
Port            Dir  Unit   Meaning
==============  ===  =====  ===================================================
load_buf_i      in   both   buffer being loaded, the load pointer
chan_we_i       in   llr    channel word write
chan_addr_i     in   llr    word address
chan_data_i     in   llr    chan_word_t
load_done_i     in   setup  frozen_i is stored in buffer load_buf_i
frozen_i        in   setup  512-bit frozen mask
label_start_i   in   setup  labeler start, one cycle after load_done_i
label_buf_i     in   setup  buffer being labeled, held until label_done_o
label_n_log2_i  in   setup  code length of that buffer's job
label_done_o    out  setup  labels are stored in buffer label_buf_i at the
                            end of this cycle
dec_buf_i       in   both   buffer of the decode view, the decode pointer
dec_llr_o       out  llr    512 channel LLRs (llr_t) of buffer dec_buf_i
dec_frozen_o    out  setup  frozen mask of buffer dec_buf_i
dec_labels_o    out  setup  node labels (node_label_e) of buffer dec_buf_i
==============  ===  =====  ===================================================

.. ============================================================================
.. interface.rst : ports, registers, records and occasion protocol
.. ============================================================================

=============================
Bingen-SCL Interface
=============================

1. Overview
===========

Bingen-SCL is a CRC-aided SCL polar decoder for the NR PDCCH blind search. Soft
bits of a CORESET arrive on an AXI4-Stream and fill one of two CCE store
buffers. Firmware programs candidates, payload sizes and RNTIs over APB4 and
writes GO. The block decodes every candidate of the occasion and writes one
64-byte record per detection and one end record per occasion into a ring in
system memory through a 128-bit AXI4 write master, then raises an interrupt.

Two builds exist, selected by the top-level parameter Build (bng_pkg::build_e).
The ue build matches the CRC against up to four RNTIs. The scan build
enumerates every candidate position itself and recovers the RNTI from the CRC
residue. Its file list (bng_scan.f) defines BNG_BUILD_SCAN, which makes
BUILD_SCAN the default of Build.

2. Ports
========

The block has one clock and one asynchronous active-low reset. The table below
lists the ports of bng_top and the value of each output while reset is applied
and until the synchronized reset is released, at the third rising clock edge
after rst_ni rises. rst_ni acts asynchronously on every flop, so it needs no
running clock and no minimum number of cycles, only the flops' minimum reset
pulse width of the target library.

=================  ===  =====  ==============================================  ========
Port               Dir  Width  Function                                        In reset
=================  ===  =====  ==============================================  ========
clk_i              in   1      clock, 384 MHz target
rst_ni             in   1      asynchronous reset, active low
s_axis_tvalid_i    in   1      stream beat valid
s_axis_tready_o    out  1      stream beat accepted                            0
s_axis_tdata_i     in   64     eight stream LLRs, LLR j in bits 8j+7 to 8j
s_axis_tkeep_i     in   8      valid LLR bytes of the last beat
s_axis_tlast_i     in   1      last beat of a fill
s_axis_tuser_i     in   2      bit 0 first-beat marker, bit 1 buffer index
psel_i             in   1      APB select
penable_i          in   1      APB enable
pwrite_i           in   1      APB write
paddr_i            in   12     APB byte address
pwdata_i           in   32     APB write data
pstrb_i            in   4      APB write strobes (ignored, full words only)
pprot_i            in   3      APB protection (ignored)
prdata_o           out  32     APB read data                                   0
pready_o           out  1      APB ready                                       0
pslverr_o          out  1      APB error                                       0
m_axi_awvalid_o    out  1      write address valid                             0
m_axi_awready_i    in   1      write address ready
m_axi_awid_o       out  4      write ID, always 0                              0
m_axi_awaddr_o     out  32     record address                                  0
m_axi_awlen_o      out  8      burst length, always 3 (4 beats)                3
m_axi_awsize_o     out  3      beat size, always 4 (16 bytes)                  4
m_axi_awburst_o    out  2      burst type, always INCR (1)                     1
m_axi_awcache_o    out  4      always 0 (device non-bufferable)                0
m_axi_awprot_o     out  3      always 0                                        0
m_axi_wvalid_o     out  1      write data valid                                0
m_axi_wready_i     in   1      write data ready
m_axi_wdata_o      out  128    write data                                      0
m_axi_wstrb_o      out  16     write strobes, always all ones                  all 1
m_axi_wlast_o      out  1      last beat of the burst                          0
m_axi_bvalid_i     in   1      write response valid
m_axi_bready_o     out  1      write response ready                            0
m_axi_bid_i        in   4      write response ID (ignored)
m_axi_bresp_i      in   2      write response, SLVERR or DECERR is an error
irq_o              out  1      interrupt, active high, level                   0
=================  ===  =====  ==============================================  ========

The APB slave completes every transfer without wait states (pready_o high in
the access phase) when out of reset. After rst_ni rises, an APB transfer or a
stream beat completes at the earliest at the fourth rising edge: two edges
release the reset synchronizer and one more sets the registered ready. The
stream slave accepts no beat and the AXI master starts no transfer while reset
is applied. Because the block has one clock domain, every port is reset
together.

The register file decodes PADDR and PWDATA in every cycle and registers the
result, so the access phase has short paths. A transfer uses the decode of the
cycle before the rising edge that completes it, which is its setup phase or,
after reset, its last wait state. A read therefore returns the register's value
at the rising edge one cycle before the transfer completes, which is the edge
that ends the setup phase when there is no wait state. A write takes effect at
the rising edge that completes the transfer.

A transfer that has not completed when reset is applied, or whose setup phase
ends by the third rising edge after rst_ni rises, completes at the
fourth rising edge after rst_ni rises, with pready_o low until then. It has the
effect, read data and PSLVERR that its address and data give in any other
cycle, and a read returns the register's value at the third rising edge. No
transfer waits longer, so an access in the first cycle after reset cannot hang
the bus.

3. Register Map
===============

Registers are 32 bits wide at word addresses. Reserved bits read as 0 and
ignore writes. Access types are RO (read only), RW, W1S (write 1 to trigger,
reads 0), W1C (write 1 to clear), WO (write only, reads 0) and RC (cleared by any
write, unchanged by a read). A read of a write-only register returns 0 without
error, and a read refused with PSLVERR returns 0.

PSLVERR is raised, and the register keeps its value, on any of the accesses
below.

* An access to an unmapped or misaligned address.
* An access to a scan register (SCAN_AL_MASK to SCAN_START) in the ue build,
  or to an RNTI or CAND register in the scan build.
* A write to an RO register.
* A write of an out-of-range value to a field whose range is given, a
  CCE_LLRS that is not a multiple of 4 included. Reserved bits are not
  checked.
* A GO while STATUS.GO_FULL is set.
* A write to RING_BASE or RING_SIZE while the result path is not idle.
* A write to RING_RD of an index at or above RING_SIZE, or of a value that
  does not lie between the current RING_RD and RING_WR, counting wrap bits.

The result path is idle when no record waits or is in flight, or when RING_SIZE
is 0 and no burst is outstanding, so the first ring set-up is accepted even
when results already wait for it. GO_FULL and the idle state are judged in the
access cycle. The RING_RD check uses RING_WR as it stood in the setup phase,
before a write response accepted at the edge that ends it. This is safe because
RING_WR only advances. A write to RING_BASE or RING_SIZE clears RING_WR and
RING_RD. Writing IRQ_STATUS.WATERMARK has no effect.

An accepted GO or CTRL write reaches the scheduler one cycle after its access
phase and shows in STATUS, OCCASION and STATUS.GO_FULL from the second cycle
after it. A read in the transfer that directly follows the write therefore
returns the values from before the write, and the transfer after that returns
the new ones. CTRL.HALT is the exception, because it is held in the register
block and acts from the clock edge that ends its access phase, so CTRL.HALT and
STATUS.HALTED show the write in the directly following transfer. A GO is judged
against GO_FULL in its access phase, which comes at least two cycles after the
access phase of the GO before it, so GO_FULL counts that GO, and two GO writes
at the smallest APB spacing never admit a fifth cancelled end record. An
occasion that starts after the GO, and the records and releases that follow,
show in later cycles.

The scan decode uses no RNTI and no candidate descriptor, so in the scan build
the RNTI and CAND registers do not exist. Firmware that writes them in the scan
build, or the scan registers in the ue build, is told so by PSLVERR. BUILD
shows which build is present.

The table below lists the registers.

=======  ==================  ====  =================================================
Offset   Name                Type  Reset
=======  ==================  ====  =================================================
0x000    ID                  RO    0x424E4753
0x004    BUILD               RO    see fields
0x008    CTRL                mix   0
0x00C    GO                  WO    0
0x010    STATUS              RO    0x00000C00
0x014    IRQ_STATUS          mix   0
0x018    IRQ_ENABLE          RW    0
0x01C    OCCASION            RO    0
0x020    CCE_LLRS            RW    108
0x024    N_CCE               RW    0
0x028    FILL_LEN0           RO    0
0x02C    FILL_LEN1           RO    0
0x030    SIZE0 to SIZE3      RW    12 (one word each, 0x030 to 0x03C)
0x040    RNTI0 to RNTI3      RW    0 (ue build only, one word each, 0x040 to 0x04C)
0x050    SCAN_AL_MASK        RW    0x1F (scan build only)
0x054    SCAN_SIZE_MASK      RW    0x1 (scan build only)
0x058    SCAN_THRESHOLD      RW    0 (scan build only)
0x05C    SCAN_START          RW    0x1000 (scan build only)
0x060    RING_BASE           RW    0
0x064    RING_SIZE           RW    0
0x068    RING_WR             RO    0
0x06C    RING_RD             RW    0
0x070    RING_WATERMARK      RW    0
0x080    CNT_DECODES         RC    0
0x084    CNT_EARLY           RC    0
0x088    CNT_SKIPPED         RC    0
0x08C    CNT_DETECTIONS      RC    0
0x090    CNT_DROPPED         RC    0
0x094    CNT_ABANDONED       RC    0
0x100    CAND0 to CAND47     RW    0 (ue build only, one word each, 0x100 to 0x1BC)
=======  ==================  ====  =================================================

3.1 Fields
----------

The fields of each register are listed below. A field not listed is reserved.

==================  =======  ====  ============================================
Register            Bits     Type  Field
==================  =======  ====  ============================================
BUILD               0        RO    build, 0 ue, 1 scan
BUILD               3:1      RO    decoder cores, 2
BUILD               31:16    RO    version, 0x0100
CTRL                0        W1S   ABORT: abandon the running occasion and
                                   cancel a pending GO
CTRL                1        RW    HALT: start no new AXI burst
CTRL                2        W1S   DISCARD0: clear the valid flag of buffer 0
                                   and release its hold (section 5.4)
CTRL                3        W1S   DISCARD1: as DISCARD0, for buffer 1
GO                  0        WO    BUFFER
GO                  1        WO    REUSE: start without a new fill
STATUS              0        RO    BUSY: an occasion has started or been
                                   cancelled and its end record is not yet
                                   queued (a pending GO alone leaves it clear)
STATUS              1        RO    PENDING: a GO waits for its buffer
STATUS              3:2      RO    VALID1, VALID0: a completed fill not yet
                                   consumed
STATUS              5:4      RO    OWNED1, OWNED0: buffer read by the search
                                   or held after SCAN_LIMIT
STATUS              7:6      RO    FILL_DONE1, FILL_DONE0: the last fill ended
                                   with TLAST, cleared at fill start
STATUS              9:8      RO    FILLING1, FILLING0
STATUS              10       RO    AXI_IDLE: no burst outstanding
STATUS              11       RO    RING_FULL
STATUS              12       RO    GO_FULL: a GO now would be refused
STATUS              13       RO    HALTED: HALT set and AXI_IDLE
IRQ_STATUS          0        W1C   OCC_DONE: an end record was written
IRQ_STATUS          1        RO    WATERMARK: unread records at least
                                   RING_WATERMARK (level)
IRQ_STATUS          2        W1C   ERROR: AXI error response
IRQ_STATUS          3        W1C   OVERFLOW: fill longer than 16,384 LLRs
IRQ_STATUS          4        W1C   DROPPED: a beat was dropped
IRQ_ENABLE          4:0      RW    one enable per IRQ_STATUS bit
OCCASION            15:0     RO    number of the last accepted GO
CCE_LLRS            7:0      RW    LLRs per CCE, 16 to 128 in steps of 4
N_CCE               7:0      RW    CCEs in the CORESET, 0 to 135
FILL_LENn           14:0     RO    LLRs accepted by the last fill of buffer n
SIZEn               7:0      RW    payload size A, 12 to 140
RNTIn               15:0     RW    RNTI value
RNTIn               31       RW    VALID
SCAN_AL_MASK        4:0      RW    bit i enables AL 2^i
SCAN_SIZE_MASK      3:0      RW    bit i enables SIZEi
SCAN_THRESHOLD      14:0     RW    margin threshold, a decode is reported
                                   when its margin is at least this value
SCAN_START          1:0      RW    size index
SCAN_START          9:2      RW    first CCE, 0 to 255
SCAN_START          12:10    RW    AL log2, 0 to 4
RING_BASE           31:6     RW    ring base address, 64-byte aligned
RING_SIZE           15:0     RW    ring slots, 0 disables the ring
RING_WR             15:0     RO    next slot written
RING_WR             16       RO    wrap bit
RING_RD             15:0     RW    next slot read by firmware, below RING_SIZE
RING_RD             16       RW    wrap bit
RING_WATERMARK      15:0     RW    0 disables the watermark interrupt
CNT_*               31:0     RC    saturating count, cleared by a write
CANDi               7:0      RW    first CCE
CANDi               10:8     RW    AL log2, 0 to 4 (AL 1 to 16)
CANDi               15:12    RW    size mask, bit s selects SIZEs, 0 unused
==================  =======  ====  ============================================

Every CTRL write sets HALT to its bit 1, so a write of ABORT or DISCARDn that
must leave the DMA halted sets HALT as well. ABORT and DISCARDn written
together act as if each were written alone in the same cycle. DISCARDn sees
the buffer as it stood before the ABORT, so it has no effect on the buffer of
the occasion that the ABORT stops, which holds no valid fill at that time.

An event bit of IRQ_STATUS is set at the rising edge after the one that takes
its beat or write response. irq_o is the registered OR of the IRQ_STATUS bits
enabled in IRQ_ENABLE, so it follows a change of either register one rising
edge later.

IRQ_STATUS.WATERMARK is registered in the DMA, which compares the unread count
(section 5.5) with RING_WATERMARK in every cycle. The level therefore changes
at the rising edge after the one at which RING_RD, RING_WR or RING_WATERMARK
changes. These are the edge that completes a write of RING_RD, RING_WATERMARK,
RING_BASE or RING_SIZE and the edge that accepts a write response. A read in
the transfer that directly follows such a write returns the level from before
the write, and the transfer after it returns the new level. irq_o follows the
level one rising edge later, which is the second rising edge after the one
that completes the write or accepts the write response. The level is 0 in
reset and while RING_WATERMARK is 0.

The block itself changes only STATUS, IRQ_STATUS, OCCASION, FILL_LENn,
RING_WR and the counters. Every other register, SCAN_START and CTRL.HALT
included, changes only by an APB write or a reset, so an APB write can meet a
change made by the block only on IRQ_STATUS, the counters, RING_RD (checked
against RING_WR) and RING_WR (cleared by a write to RING_BASE or RING_SIZE).
Section 6 gives the outcome of each such meeting, and of each CTRL or GO
request that meets an event of the occasion flow.

3.2 Counters
------------

The counters are 32 bits wide and exist in both builds. Each stops at
2^32 - 1 and is cleared by a write of any value. The table below gives the
event each one counts and when it is added.

==============  =============================================  ====================
Counter         Event                                          Added
==============  =============================================  ====================
CNT_DECODES     a decode run by a core                         one cycle after the
                                                               DMA takes the core's
                                                               result
CNT_EARLY       a decode ended early (every path flagged)      as CNT_DECODES
CNT_SKIPPED     ue: a candidate and size pair neither issued   one cycle after the
                nor found invalid (every pair of a cancelled   DMA takes the end
                GO), each pair of a merged decode once.        record
                scan: a position not searched
CNT_DETECTIONS  a detection record                             as CNT_DECODES
CNT_DROPPED     a stream beat dropped outside a fill           one cycle after the
                                                               beat is taken
CNT_ABANDONED   an unfinished fill discarded by a first beat   one cycle after the
                                                               first beat is taken
==============  =============================================  ====================

A read does not change a counter. A write in the same cycle as an increment
clears the counter and then adds the increment, so the counter holds that
increment and no event is lost. An increment that would pass 2^32 - 1 leaves
the counter at 2^32 - 1.

4. Stream Protocol
==================

A fill writes one CCE store buffer from LLR 0. Its first beat has TUSER bit 0
set and names the buffer in TUSER bit 1, and its last beat has TLAST. TUSER is
read on the first beat only. LLRs are saturated to [-31, +31] and stored. The
fill's length is 8 LLRs per beat, and on the TLAST beat the number of set TKEEP
bits, which may be 0. The count ignores where the bits lie, so a source with k
LLRs in its last beat must set TKEEP bits 0 to k - 1. LLR j of a beat is always
stored at position 8 x beat + j, and positions at or past the fill's length
are never decoded. TKEEP is ignored on other beats. s_axis_tready_o depends on
s_axis_tuser_i of the same beat (a first beat for a buffer that is owned or
valid is not taken), so a source must hold TUSER stable while TVALID is high,
as AXI4-Stream requires, and must not derive TVALID or TUSER from TREADY. While a fill runs, FILLINGn is set, FILL_DONEn is clear and FILL_LENn
gives the LLRs accepted so far. At TLAST the buffer becomes valid and
FILL_DONE is set.

A first beat always starts a new fill at LLR 0. An unfinished fill into either
buffer is then discarded: its buffer is neither valid nor filling, its
FILL_LEN is 0 and CNT_ABANDONED counts it. A beat without the marker outside a
fill is accepted, dropped, counted in CNT_DROPPED and sets IRQ_STATUS.DROPPED.
LLRs past 16,384 in one fill are accepted and dropped and set
IRQ_STATUS.OVERFLOW, and FILL_LEN stays 16,384. Every such beat sets
OVERFLOW again, also after firmware has cleared it.

A first beat is held with TREADY low while its buffer is owned or valid. The
stream therefore never overwrites a buffer that has not yet been searched. A
buffer that firmware will not search is released with CTRL.DISCARDn, which
clears the valid flag and leaves FILL_DONEn and FILL_LENn unchanged. A first
beat held by the valid flag alone is accepted in the second cycle after the
access phase of the DISCARDn. Beats of a fill in progress are accepted at one
per cycle.

5. Occasion Protocol
====================

5.1 GO
------

A GO write copies the live configuration (CCE_LLRS, N_CCE, SIZE, and RNTI and
CAND in the ue build or the scan registers in the scan build) into a pending
set, takes the next occasion number
(OCCASION + 1, modulo 2^16) and sets STATUS.PENDING. Firmware may rewrite the
live registers at once. The pending occasion starts when its buffer is valid,
or at once when REUSE is set, and in both cases only while the buffer is not
filling. At the start the buffer's valid flag is consumed, a running occasion
is abandoned, and the pending set becomes the running set.

A GO while another GO is pending cancels the pending one. A cancelled GO ends
with an end record that has the CANCELLED flag and every candidate skipped.
CTRL.ABORT abandons the running occasion and cancels a pending GO. With no
occasion open it has no effect. An occasion is open from its GO until its end
record is queued. A GO is refused with PSLVERR and changes nothing when seven
occasions are open, or when a GO is pending and END_QUEUE_DEPTH (4) cancelled
end records already wait behind the running occasion, so that the GO would need
a fifth. STATUS.GO_FULL shows this in advance. CTRL.ABORT is never refused, so
a pending GO that it cancels can be the fifth cancelled end record. A GO in the
cycle a pending occasion could start cancels it. ABANDONED and ABORTED are set
only when jobs remained unissued. A job already offered to rate recovery when
its occasion stops is still decoded and reported.

5.2 Jobs
--------

In the ue build a job is a pair (candidate i, size s) with bit s of CANDi's
size mask set. Jobs are ordered by AL (highest first), then candidate index,
then size index. Two jobs with equal (first CCE, AL, size) are merged into one
decode, reported with the lowest candidate index and a mask of every merged
candidate. A job is invalid, and is not decoded, when first CCE + AL > N_CCE,
when its E = AL x CCE_LLRS is smaller than A + 24, or when its last LLR
((first CCE + AL) x CCE_LLRS) exceeds the buffer's FILL_LEN. A job inside the
CORESET that fails only the last test also sets the SHORT_FILL flag of the end
record. REUSED copies GO.REUSE of an occasion that started, also one that
waited for a new fill. A cancelled GO never sets REUSED and reports an invalid
mask of 0.

With two cores, core 0 takes jobs from the highest-AL end of the order and
core 1 from the lowest, each when it has a free channel buffer. A merged decode
is issued when a core reaches one of its jobs, core 0 at its first and core 1
at its last. The order of detection records within an occasion is the order in
which decodes complete, core 0 first when two complete in the same cycle.

In the scan build a job is a position (AL, first CCE, size index), written as
scan_pos_t in SCAN_START and in the end record. Positions are taken in scan
order: AL from 16 down to 1 among the ALs enabled in SCAN_AL_MASK, then every
first CCE that is a multiple of AL with first CCE + AL <= N_CCE, upwards, then
every size index enabled in SCAN_SIZE_MASK, upwards. An occasion starts at the
first position at or after SCAN_START in this order, comparing AL downwards,
then CCE and size index upwards. SCAN_START therefore need not be a position
itself, and its reset value 0x1000 (AL 16, CCE 0, size 0) starts at the
beginning of the order.

A position is invalid when its E = AL x CCE_LLRS is smaller than A + 24, or
when (first CCE + AL) x CCE_LLRS exceeds the buffer's FILL_LEN. An invalid
position is not decoded and does not count towards the 96 decodes. It is
counted in the end record's invalid count, and one that fails only the fill
test sets SHORT_FILL. The job index of a scan detection record is the number
of decodes the occasion issued before it, 0 to 95. A decode is reported when
its margin is at least SCAN_THRESHOLD (Bingen-SCL Algorithm, section 12).

The search stops after its 96th decode. If positions remain in the order,
SCAN_LIMIT is set and the next position is the first position not searched,
which the end record reports. A GO with REUSE and with SCAN_START set to that
position continues the search where it stopped, on the same soft bits, which
the buffer keeps until then (section 5.4). When the search reaches the end of
the order, the field reads 0x1000 and SCAN_LIMIT is clear, so firmware that
copies the field into SCAN_START after every occasion sweeps the CORESET again. A
135-CCE CORESET with every AL and four sizes has 1,036 positions, which take
11 occasions when every position is valid. The skipped count is the number of
positions from the first position not searched to the end of the order.

Scan positions are issued strictly in scan order, each to the core with more
free channel buffers, core 0 when both have the same number. The two-ended
dispatch of the ue build is not used for two reasons. The last position of a
96-decode window is found only when the enumeration reaches it, and issuing in
order keeps the searched positions a prefix of the order, so that an occasion
stopped early is still described exactly by its first position not searched.
The AL 16 positions therefore come first and back to back. At 128 LLRs per CCE
each takes 272 cycles of rate recovery, so the AL 16 part of an occasion can be
limited by rate recovery rather than by the cores.

5.3 End of an Occasion
----------------------

An occasion ends when every job has been issued and has reported, or when it is
abandoned and every issued job has reported. Jobs neither issued nor found
invalid are skipped. The end record follows every detection record of its
occasion. End records are written in GO order, and no job of the next occasion
starts before the end record of the previous one has been queued.

In the scan build an abandoned or aborted occasion reports as its first
position not searched the first position that was neither issued nor found
invalid. Every position before it was searched or counted invalid, and none
after it. A cancelled GO reports the first position at or after its
SCAN_START (0x1000 when there is none), every position from there to the end
of the order as skipped, and an invalid count of 0.

A scan occasion that has issued its 96th decode issues nothing more. A GO
whose occasion starts, or a CTRL.ABORT, after that decode was issued and before
the end record is queued does not change the end record. SCAN_LIMIT is set when
positions remain, ABANDONED and ABORTED are clear, and the counts and the first
position not searched are those of an occasion that was not stopped.

5.4 Buffer Ownership
--------------------

A buffer is owned from its occasion's start until the scheduler has finished or
abandoned issuing from it and rate recovery holds no job that reads it,
whichever occasion the job belongs to. A reuse GO on a buffer that is still
read by an abandoned occasion's job therefore keeps the buffer owned until that
job has read its LLRs.

In the scan build a buffer stays owned after an occasion on it ends with
SCAN_LIMIT, so that the continuation searches the same soft bits. The buffer
is then held. STATUS.OWNEDn stays set, a first beat for the buffer is stalled,
and its valid flag stays clear. The hold ends when one of the following occurs:

* an occasion starts on the buffer, which while it is held can only be a GO
  with REUSE;
* CTRL.DISCARDn is written for the buffer;
* a GO without REUSE for the buffer is accepted.

A GO without REUSE waits for a new fill, which the hold would stall, so it
releases the hold when it is accepted. For the same reason an occasion that
ends with SCAN_LIMIT while a GO without REUSE for its buffer is pending leaves
the buffer free. CTRL.ABORT, a cancelled GO and a GO for the other buffer leave
a hold in place. A release shows in STATUS.OWNEDn from the second cycle
after the write's access phase, as every GO or CTRL write does (section 3),
unless rate recovery still reads the buffer. Firmware that will not
continue a search must write DISCARDn or a GO without REUSE before the next
fill into that buffer can complete.

5.5 Ring
--------

Record r is written to RING_BASE + 64 x RING_WR as one 4-beat INCR burst.
The address and data channels run on their own, so the first data beat of a
burst can be offered in the cycle of its address or, with AWREADY low, before
it, and the slave must accept write data ahead of its address. At most four
bursts are outstanding, counted from the start of a burst to its write
response.
RING_WR advances, with its wrap bit toggling at RING_SIZE, when the write
response returns. The ring is full when the unread count, RING_WR - RING_RD
counting the wrap bits, equals RING_SIZE. While full the DMA waits. Results
back up into the cores, which stall, so no record is lost. Firmware frees slots
by writing RING_RD. A write response with SLVERR or DECERR sets IRQ_STATUS.ERROR
and the slot still counts as written. The write response of an end record
sets OCC_DONE, together with ERROR when that response is an error, at the edge
given in section 3.1.

CTRL.HALT stops new bursts. A burst already started completes. While HALT is
set the DMA still accepts results and end records into its queue of four
records and counts them (section 3.2). A result without a detection needs no
queue slot, so decodes that find nothing go on, and a detection or end record
that finds the queue full waits in its core or in the scheduler. The queued
records are written once HALT is cleared, and are lost at a reset. STATUS.AXI_IDLE
is set when no burst is outstanding. The block must be reset only together
with its interconnect, or after HALT has been set and AXI_IDLE seen.

5.6 Reset
---------

Reset forgets every occasion, pending GO and cancelled end record, releases
both holds, clears both valid flags, fill lengths and counters, and sets every
register to its reset value. The stream slave holds TREADY low, and after reset
the first accepted beat must carry the marker, otherwise it is dropped. The APB
slave completes no transfer in reset. The AXI master holds AWVALID and WVALID
low.

6. Concurrent Requests
======================

The table below gives the outcome wherever two requests meet on one resource.

+------------------------------------------------+-------------------------------------------------+
| Requests                                       | Outcome                                         |
+================================================+=================================================+
| counter write and increment, same cycle        | the counter holds the increment                 |
+------------------------------------------------+-------------------------------------------------+
| counter at 2^32 - 1 and an increment           | the counter stays at 2^32 - 1                   |
+------------------------------------------------+-------------------------------------------------+
| IRQ_STATUS write of 1 and a new event of that  | the bit stays set                               |
| bit, same cycle                                |                                                 |
+------------------------------------------------+-------------------------------------------------+
| IRQ_STATUS write and a change of the WATERMARK | no effect on the bit, which follows the unread  |
| level                                          | count one cycle later (section 3.1)             |
+------------------------------------------------+-------------------------------------------------+
| read of a register that changes during the     | the value at the end of the setup phase is      |
| transfer                                       | returned                                        |
+------------------------------------------------+-------------------------------------------------+
| GO or CTRL write and the next APB transfer     | a read in the directly following transfer       |
|                                                | returns STATUS, OCCASION and GO_FULL from       |
|                                                | before the write (STATUS.HALTED excepted, which |
|                                                | follows CTRL.HALT at once), and the transfer    |
|                                                | after it returns them with the write's effect.  |
|                                                | A GO in the directly following transfer is      |
|                                                | judged against a GO_FULL that already counts    |
|                                                | the first GO (section 3)                        |
+------------------------------------------------+-------------------------------------------------+
| APB transfer not completed when reset is       | held with pready_o low, completes at the fourth |
| applied, or whose setup phase ends by the      | rising edge after rst_ni rises with its usual   |
| third rising edge after rst_ni rises           | effect (section 2)                              |
+------------------------------------------------+-------------------------------------------------+
| two cores complete in the same cycle           | core 0's result is queued first                 |
+------------------------------------------------+-------------------------------------------------+
| GO and TLAST for the same buffer, same cycle   | the fill completes, and the pending occasion    |
|                                                | starts on it in a later cycle                   |
+------------------------------------------------+-------------------------------------------------+
| GO while a GO is pending                       | the pending GO is cancelled, its end record     |
|                                                | queued after the running occasion's             |
+------------------------------------------------+-------------------------------------------------+
| GO with REUSE for a buffer that is not         | a first beat accepted by the second cycle after |
| filling, and a first beat for that buffer      | the access phase of the GO wins. The fill       |
|                                                | starts, and the occasion starts after its TLAST |
|                                                | and consumes it. A later first beat waits while |
|                                                | the occasion searches the old contents          |
+------------------------------------------------+-------------------------------------------------+
| firmware writes RING_RD while the DMA advances | both take effect, and the unread count uses the |
| RING_WR                                        | new values in the next cycle and WATERMARK in   |
|                                                | the cycle after. The write is checked against   |
|                                                | RING_WR as section 3 gives                      |
+------------------------------------------------+-------------------------------------------------+
| RING_RD or RING_WATERMARK write and the next   | a read of IRQ_STATUS in the directly following  |
| APB transfer                                   | transfer returns WATERMARK from before the      |
|                                                | write, and the transfer after it returns the    |
|                                                | new level (section 3.1)                         |
+------------------------------------------------+-------------------------------------------------+
| RING_BASE or RING_SIZE write and a result      | the write is judged in its access cycle. If it  |
| arriving at the DMA                            | is accepted, the result goes to the new ring. A |
|                                                | result taken in the access cycle itself may     |
|                                                | count as waiting or not (the order is free),    |
|                                                | and RING_WR and the burst address always follow |
|                                                | the ring the record went to                     |
+------------------------------------------------+-------------------------------------------------+
| APB write to a live register after GO          | the pending set holds the values before the     |
|                                                | write. APB carries one transfer at a time, so   |
|                                                | the two cannot meet in one cycle                |
+------------------------------------------------+-------------------------------------------------+
| a first beat in the cycle a buffer is released | the beat is accepted at the earliest in the     |
|                                                | cycle after the release                         |
+------------------------------------------------+-------------------------------------------------+
| ABORT and GO in consecutive writes             | the abort applies to the occasions that exist   |
|                                                | before the GO, and the GO becomes pending       |
+------------------------------------------------+-------------------------------------------------+
| DISCARD of a buffer that is filling or owned   | ignored, except that a hold is released. A      |
|                                                | DISCARDn that acts in the cycle a first beat    |
|                                                | for buffer n is accepted is ignored too, and    |
|                                                | the fill continues                              |
+------------------------------------------------+-------------------------------------------------+
| GO without REUSE for a held buffer             | the hold is released, and the GO waits for a    |
|                                                | new fill                                        |
+------------------------------------------------+-------------------------------------------------+
| scan occasion ends with SCAN_LIMIT while a GO  | the buffer is not held, and the GO waits for a  |
| without REUSE for its buffer is pending        | new fill                                        |
+------------------------------------------------+-------------------------------------------------+
| GO start or ABORT after the 96th decode of a   | the end record is unchanged, SCAN_LIMIT when    |
| scan occasion                                  | positions remain, never ABANDONED or ABORTED    |
+------------------------------------------------+-------------------------------------------------+
| ABORT in the cycle a pending occasion could    | the pending GO is cancelled. It does not start, |
| start                                          | its buffer keeps its valid flag, and its end    |
|                                                | record has CANCELLED                            |
+------------------------------------------------+-------------------------------------------------+
| ABORT in the cycle a decided start takes       | the start stands. The occasion it replaced ends |
| effect, which is the ABORT whose access phase  | with ABANDONED, and the new occasion ends with  |
| follows the accepted TLAST of the pending GO's | ABORTED before it issues a job, every job       |
| buffer by one cycle                            | skipped and its buffer consumed. An ABORT whose |
|                                                | access phase is in the TLAST cycle or earlier   |
|                                                | cancels the pending GO as in the row above      |
+------------------------------------------------+-------------------------------------------------+
| GO in the cycle a decided start takes effect,  | the start stands, the new occasion consumes its |
| which is the GO whose access phase follows the | buffer, and the occasion it replaced ends with  |
| accepted TLAST of the pending GO's buffer by   | ABANDONED. The GO then becomes pending behind   |
| one cycle                                      | the new occasion. A GO whose access phase is in |
|                                                | the TLAST cycle or earlier cancels the pending  |
|                                                | GO, whose buffer keeps its valid flag           |
+------------------------------------------------+-------------------------------------------------+
| ABORT, or a GO whose occasion starts, in the   | a job whose hand-off to rate recovery completes |
| cycle the running occasion hands a job to rate | in that cycle is decoded and reported. ABORTED  |
| recovery                                       | or ABANDONED is set only when a job is left     |
|                                                | unissued after that cycle                       |
+------------------------------------------------+-------------------------------------------------+
| HALT write and a burst ready to start          | every record whose burst the DMA has started by |
|                                                | the access cycle is written, at most four. With |
|                                                | AWREADY high, their addresses are offered one   |
|                                                | per cycle. No other burst starts while HALT is  |
|                                                | set, although results are still queued and      |
|                                                | counted (section 5.5)                           |
+------------------------------------------------+-------------------------------------------------+
| DISCARDn and the TLAST of a fill into buffer n | the discard acts in the cycle after its access  |
|                                                | phase. A TLAST accepted in that cycle or later  |
|                                                | leaves the buffer valid, and an earlier one is  |
|                                                | discarded. A DISCARDn that acts in the cycle a  |
|                                                | pending occasion's start on buffer n is decided |
|                                                | has no effect, and the occasion starts on the   |
|                                                | fill                                            |
+------------------------------------------------+-------------------------------------------------+
| GO without REUSE for valid buffer n, and       | the occasion starts on the fill, and the        |
| DISCARDn in the directly following transfer    | discard has no effect. A DISCARDn in the        |
|                                                | transfer directly before the GO clears the      |
|                                                | valid flag first, and the GO waits for a new    |
|                                                | fill                                            |
+------------------------------------------------+-------------------------------------------------+
| first beat held by the valid flag of buffer n, | the beat is accepted in the second cycle after  |
| and DISCARDn                                   | the access phase of the DISCARDn                |
+------------------------------------------------+-------------------------------------------------+
| DISCARDn in the cycle an occasion on buffer n  | the hold does not begin, and the buffer is      |
| ends with SCAN_LIMIT                           | released once rate recovery no longer reads it. |
|                                                | A DISCARDn one cycle earlier is ignored,        |
|                                                | because the buffer is owned, and the hold       |
|                                                | begins                                          |
+------------------------------------------------+-------------------------------------------------+

7. Records
==========

Each record is 16 little-endian 32-bit words (64 bytes). Word 0 is at the
lowest address. Word 0 bits 7:0 give the type.

7.1 Detection Record (ue, type 0x01)
------------------------------------

The table below gives the fields.

=====  =======  ================================================================
Word   Bits     Field
=====  =======  ================================================================
0      7:0      type, 0x01
0      31:16    occasion number
1      5:0      candidate index (lowest merged candidate)
1      10:8     AL log2
1      23:16    first CCE
1      24       core
1      27:26    size index
2      7:0      payload size A
2      17:16    RNTI slot
3      15:0     RNTI
3      31:16    margin (signed)
4      31:0     merged-candidate mask, candidates 0 to 31
5      15:0     merged-candidate mask, candidates 32 to 47
8-12   all      payload, a_i in word 8 + i/32, bit i mod 32; unused bits 0
=====  =======  ================================================================

Other words and bits are 0.

7.2 Scan Detection Record (scan, type 0x02)
-------------------------------------------

The table below gives the fields.

=====  =======  ================================================================
Word   Bits     Field
=====  =======  ================================================================
0      7:0      type, 0x02
0      31:16    occasion number
1      6:0      job index, decodes issued before this one in the occasion
1      10:8     AL log2
1      23:16    first CCE
1      24       core
1      27:26    size index
2      7:0      payload size A
3      15:0     recovered RNTI
3      31:16    margin (signed)
8-12   all      payload, a_i in word 8 + i/32, bit i mod 32; unused bits 0
=====  =======  ================================================================

Other words and bits are 0.

7.3 End Record (type 0x03)
--------------------------

The table below gives the fields.

=====  =======  ================================================================
Word   Bits     Field
=====  =======  ================================================================
0      7:0      type, 0x03
0      31:16    occasion number
1      7:0      decodes run
1      15:8     decodes ended early
1      21:16    status flags: 0 CANCELLED, 1 ABANDONED, 2 ABORTED,
                3 SHORT_FILL, 4 SCAN_LIMIT, 5 REUSED
2      31:0     ue: skipped mask, candidates 0 to 31.
                scan: skipped count, positions not searched
3      15:0     ue: skipped mask, candidates 32 to 47
3      12:0     scan: first position not searched, as SCAN_START
4      31:0     ue: invalid mask, candidates 0 to 31.
                scan: invalid count, invalid positions found
5      15:0     ue: invalid mask, candidates 32 to 47. scan: 0
=====  =======  ================================================================

SCAN_LIMIT is set only in the scan build, when the 96th decode left positions
unsearched. The counts of the scan build are below 2,048.

Results without a detection write no record. A core result without a
detection carries margin, RNTI, RNTI slot and payload of 0.

In the ue build a candidate is skipped when at least one of its jobs was
neither issued nor found invalid, and invalid when at least one of its jobs was
invalid. Jobs outside the CORESET or with E < K are found invalid at the start.
The fill-length check is made when a job is reached, so a job past the fill
that was never reached is listed as skipped. Two jobs merge only when their
size index is equal, so two SIZE registers with equal values give separate
decodes. A candidate whose size mask is 0 is neither. A cancelled occasion
lists every candidate with a nonzero size mask as skipped.

8. Errors and Limits
====================

The table below gives the outcome of each error and limit case.

==============================================  ===============================================
Case                                            Outcome
==============================================  ===============================================
fill longer than 16,384 LLRs                    excess dropped, IRQ_STATUS.OVERFLOW
beat without first marker outside a fill        dropped, CNT_DROPPED, IRQ_STATUS.DROPPED
first beat inside an unfinished fill            old fill discarded, CNT_ABANDONED, new fill
first beat for an owned or valid buffer         stream stalled until released or discarded
scan occasion ends with SCAN_LIMIT              buffer held until a GO with REUSE starts on it,
                                                DISCARDn, or a GO without REUSE for it
GO before its buffer is filled                  occasion waits, a running occasion continues
GO during an occasion                           old occasion abandoned once the new one starts,
                                                its end record, then the new occasion
GO while another GO waits                       waiting GO cancelled, all-skipped end record
GO with four cancelled end records waiting      refused with PSLVERR, STATUS.GO_FULL
candidate outside the CORESET, or E < K         not decoded, listed invalid
candidate past the buffer's FILL_LEN            not decoded, listed invalid, SHORT_FILL
no valid RNTI (ue)                              every decode fails, end record written
more than 96 valid scan positions               positions after the 96th decode skipped,
                                                SCAN_LIMIT, first position not searched
ring full                                       DMA waits, cores stall, nothing lost
AXI error response                              IRQ_STATUS.ERROR, slot counted
register value out of range                     PSLVERR, register unchanged
register of the other build                     PSLVERR, nothing changes
reset                                           every port idle, all occasions forgotten
==============================================  ===============================================

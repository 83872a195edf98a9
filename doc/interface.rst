.. =============================================================================
.. interface.rst : ports, registers, descriptor and memory formats
.. =============================================================================

=================================
Sungrebe-OF Interface Datasheet
=================================

1 Ports
=======

The block has one clock and one synchronous active-low reset. The APB4
subordinate, the AXI4 manager and the interrupt are all synchronous to
``clk_i``. The ports of ``sgof_top`` are listed below.

=============  ====  =====  ==================================================
Port           Dir   Width  Description
=============  ====  =====  ==================================================
clk_i          in    1      Clock for engine, APB and AXI
rst_ni         in    1      Synchronous reset, active low
psel_i         in    1      APB select
penable_i      in    1      APB enable
pwrite_i       in    1      APB write
paddr_i        in    12     APB byte address, bits 1:0 ignored
pwdata_i       in    32     APB write data
pstrb_i        in    4      APB write strobes
pprot_i        in    3      APB protection, ignored
prdata_o       out   32     APB read data
pready_o       out   1      APB ready
pslverr_o      out   1      APB error
m_axi_aw*      out          AW channel: awid 4, awaddr 32, awlen 8, awsize 3,
                            awburst 2, awlock 1, awcache 4, awprot 3, awqos 4,
                            awvalid 1; awready in
m_axi_w*       out          W channel: wdata 128, wstrb 16, wlast 1, wvalid 1;
                            wready in
m_axi_b*       in           B channel: bid 4, bresp 2, bvalid 1; bready out
m_axi_ar*      out          AR channel: as AW
m_axi_r*       in           R channel: rid 4, rdata 128, rresp 2, rlast 1,
                            rvalid 1; rready out
irq_o          out   1      Level interrupt, registered
=============  ====  =====  ==================================================

The AXI ports are named ``m_axi_<channel><signal>_<dir>`` (for example
``m_axi_awaddr_o``). Every burst is INCR with AWSIZE and ARSIZE of 4 (16 bytes),
AWCACHE and ARCACHE 0011, and PROT, LOCK and QOS zero.

1.1 APB behaviour
-----------------

Every APB transfer has exactly one wait state, so a transfer takes three
cycles and back-to-back transfers complete one every three cycles. PRDATA
and PSLVERR are driven from flops, and PREADY from a flop gated with
``rst_ni``. The cycles of one transfer are listed below.

==============  ====  =======  ======  ========================================
Cycle           PSEL  PENABLE  PREADY  Action
==============  ====  =======  ======  ========================================
Setup           1     0        0       address, direction and CTRL bits taken
First access    1     1        0       read data and PSLVERR formed
Second access   1     1        1       PRDATA and PSLVERR valid, write acts
==============  ====  =======  ======  ========================================

A write takes effect in the second access cycle, the one in which PREADY is
high, and a read that starts in the next cycle returns the new value. This
cycle is the cycle of the write in section 4, for a push, an abort, a clear,
a pop and a write-one-to-clear alike. A read returns the registers as they
are in the first access cycle, one cycle before PREADY rises. A write with a
PSTRB bit low leaves that byte of the register unchanged. PSLVERR is raised
for an access outside the register map and for a refused push (section 4.2).
The response to a push is formed in the first access cycle from the state
that the queue and the hold will have in the second, so it always matches
what the push does. While ``rst_ni`` is low, PREADY is low.

1.2 AXI behaviour
-----------------

Read data of different channels may return in any order and interleave, and
the block holds RREADY high while any read is outstanding. A write burst is
issued only when all of its data is buffered, and W beats follow AW order. At
most eight channel read bursts (ARID 0 and 1), 32 line-fill bursts (ARID 2)
and eight write bursts are outstanding. While
``rst_ni`` is low, every VALID and READY output is low. The AXI subordinate is
expected to be reset with the block. A burst never crosses a 4 KB boundary or
the end of a row, and never leaves the window of the buffer it serves
(section 5.3).

The read IDs are listed below. Every write uses AWID 0.

====  ======================================================================
ID    Stream
====  ======================================================================
0     read channel 0: new frame (pyramid pass), I1 (first pass), flow (later
      passes)
1     read channel 1: coarse flow (first pass), invariant records (later
      passes)
2     I2 cache line fills (first pass)
====  ======================================================================

2 Registers
===========

All registers are 32 bits wide at word-aligned offsets. The register map is
listed below. Offsets not listed read as zero, ignore writes and raise
PSLVERR.

======  ==============  ======  ===========================================
Offset  Name            Access  Description
======  ==============  ======  ===========================================
0x000   ID              RO      0x5347_4F46
0x004   CONFIG          RO      Build parameters
0x008   CTRL            WO      Push, abort and clear commands, read 0
0x00C   STATUS          RO      Engine state
0x010   STICKY          W1C     Refused-push flags
0x014   IRQ_STATUS      W1C     Interrupt causes
0x018   IRQ_ENABLE      RW      Interrupt mask, reset 0
0x020   CPL_INFO        RO      Head of the completion FIFO
0x024   CPL_ADDR        RO      First failing address of the head record
0x028   CPL_CYCLES      RO      Cycle count of the head record
0x02C   CPL_POP         WO      Any write pops the head record
0x040   PREV_BASE       RW      Previous frame, level 0
0x044   PREV_STRIDE     RW      Previous frame stride in bytes
0x048   NEW_BASE        RW      New frame, level 0
0x04C   NEW_STRIDE      RW      New frame stride in bytes
0x050   PREV_PYR_BASE   RW      Pyramid buffer of the previous frame
0x054   NEW_PYR_BASE    RW      Pyramid buffer of the new frame
0x058   FLOW_BASE       RW      Output flow buffer
0x05C   FLOW_STRIDE     RW      Output flow stride in bytes
0x060   WORK_BASE       RW      Work buffer
0x064   SIZE            RW      Bits 15:0 width, 31:16 height
0x068   ALPHA2          RW      Bits 23:0, units of 1/256 grey level squared
0x06C   ITERS           RW      Bits 6:0, 14:8, 22:16, 30:24 iterations of
                                levels 0 to 3
0x070   TAG             RW      Bits 15:0 software tag, bit 16 pyramid-only
======  ==============  ======  ===========================================

The registers from 0x040 to 0x070 are the staging registers. They reset to
zero and are not used by a job until they are pushed. Bits outside the fields
of ALPHA2, ITERS and TAG read as zero, and so do bits 31:3 of IRQ_ENABLE.
ALPHA2 reads back the value written, and a zero ALPHA2 is replaced by one in
the descriptor at the push.

The fields of CONFIG, CTRL, STATUS, STICKY, IRQ_STATUS, IRQ_ENABLE and
CPL_INFO are listed below.

============  ======  =====================================================
Register      Bits    Field
============  ======  =====================================================
CONFIG        3:0     NUM_STAGES
CONFIG        7:4     PYR_LEVELS
CONFIG        26:16   MAX_WIDTH
CTRL          0       PUSH: copy the staging registers into the queue
CTRL          1       ABORT: end the active job
CTRL          2       CLEAR: leave the failure hold
STATUS        0       BUSY: a job is active
STATUS        1       HOLD: failure hold
STATUS        4:2     queued descriptors, 0 to 4
STATUS        7:5     completion records, 0 to 5
STICKY        0       a push found the queue full
STICKY        1       a push was refused during the failure hold
IRQ_STATUS    0       DONE: a job ended done
IRQ_STATUS    1       ERROR: a job ended invalid, bus error or window error
IRQ_STATUS    2       ABORT: a job ended aborted
IRQ_ENABLE    2:0     enables of IRQ_STATUS bits 2:0
CPL_INFO      15:0    tag
CPL_INFO      18:16   result
CPL_INFO      31      valid: the completion FIFO is not empty
============  ======  =====================================================

When several CTRL bits are written at once, they act in the order CLEAR,
ABORT, PUSH. ``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is
set. It follows IRQ_STATUS AND IRQ_ENABLE two cycles after the cycle in which
either changes, which is a completion, a write-one-to-clear or an IRQ_ENABLE
write. A cause that is set and cleared in the same cycle stays set. CPL_ADDR,
CPL_CYCLES and the tag read zero when the FIFO is empty, and CPL_POP on an
empty FIFO has no effect.

3 Descriptor
============

A descriptor is the content of the staging registers at the push. Its
constraints are listed below. A descriptor that breaks any of them is invalid.

* every iteration count of levels 0 to PYR_LEVELS-1 is 1 to 64 (counts of
  unused levels are ignored);
* the width is at most MAX_WIDTH and the height at most 4095;
* the coarsest level, ``ceil(W / 2^(PYR_LEVELS-1))`` by
  ``ceil(H / 2^(PYR_LEVELS-1))``, is at least 16 by 16;
* every base address and stride is a multiple of 16;
* PREV_STRIDE and NEW_STRIDE are at least the width, FLOW_STRIDE at least four
  times the width;
* no buffer (section 5) ends past 2^32.

A pyramid-only descriptor needs only NEW_BASE, NEW_STRIDE, NEW_PYR_BASE, the
size and PYR_LEVELS to be valid. Its other fields are not checked or used.

The buffers that a job writes (flow, work and new pyramid) must not overlap
one another or the buffers that it only reads (previous frame, new frame and
previous pyramid). This rule is not checked, and the result of a job that
breaks it is undefined.

4 Jobs
======

4.1 Normal operation
--------------------

Software writes the staging registers and then writes CTRL.PUSH. The queue
holds up to four descriptors. A job starts in the cycle when the engine is not
busy, the queue is not empty, the completion FIFO has fewer than five records
and the failure hold is clear. Each condition is taken as it stands at the
start of that cycle, so a push, a pop, a clear or a completion record acts on
the start from the next cycle on. A job pushed to an idle engine therefore
starts in the cycle after its push, and a queued job starts in the cycle after
the completion record of the job before it. At the start the head descriptor
is copied to the shadow and popped, and STATUS.BUSY rises. A job is active
from that cycle up to the cycle its completion record is written, which it
excludes. A STATUS read whose first access cycle is a job's start cycle shows
BUSY high and still counts the job as queued. One whose first access cycle is
the completion cycle shows BUSY low and does not yet count the record.

A job runs a pyramid pass (skipped when PYR_LEVELS is 1), then the passes of
every level from PYR_LEVELS-1 to 0. A pyramid-only job runs the pyramid pass
alone. Level l runs ``P = ceil(n(l) / NUM_STAGES)`` passes. A pass starts only
after every write of the pass before it has been acknowledged.

At the end a completion record is written to the completion FIFO. It holds the
tag, the result, the first failing address and the job's cycle count, which is
the number of cycles from the start cycle to the completion cycle, inclusive.
The matching IRQ_STATUS bit is set in the same cycle.

4.2 Results and failures
------------------------

The job results are listed below.

=====  ============  =========================================================
Code   Result        Cause
=====  ============  =========================================================
0      DONE          all passes completed
1      INVALID       the descriptor breaks a constraint of section 3
2      BUS_ERROR     SLVERR or DECERR on R or B
3      WINDOW_ERROR  a burst would leave its buffer's window
4      ABORTED       CTRL.ABORT accepted while the job was active
=====  ============  =========================================================

A failure is latched in the cycle an abort is accepted while a job is active,
a descriptor is found invalid, or the first error response or window violation
of the job is seen. In that cycle the queue is emptied and the failure hold
starts. An abort is latched in the cycle of its write. An error response is
latched four cycles after the R beat that carries it, or four cycles after
the B handshake. A burst may still start in the five cycles after the failing
response or the abort write, and from the sixth cycle on none starts. The job
waits for every outstanding burst (an issued write burst always completes its
W beats), clears the datapath and writes its completion record. The record is
written at most nine cycles after the job's last R beat or B handshake or
after the latch of an error response, and at most eleven cycles after the
write of an abort, whichever is latest.

An invalid job issues no memory traffic. Its completion record is written
seven cycles after the start when a field breaks a constraint (cycle count 8),
and 3 (PYR_LEVELS + 1) + 11 cycles after it when only a buffer end does (cycle
count 3 (PYR_LEVELS + 1) + 12). The descriptor is found invalid, and the
failure latched, two cycles before the record is written. An abort up to five
cycles after the start, or up to 3 (PYR_LEVELS + 1) + 9 cycles after it when
only a buffer end breaks a constraint, therefore ends the job ABORTED.

The first failing address is the address of the burst that failed, or zero
for DONE, INVALID and ABORTED. Later errors of the same job are ignored. An
abort accepted while the job is active and has not failed in an earlier cycle
ends it ABORTED. An abort accepted from the second cycle after the job's last
B handshake up to the cycle before its completion record ends it ABORTED, with
the cycle count it would have had as DONE. An abort in the cycle of the last
B handshake or the next drains as any other abort.

During the hold, a push is refused with PSLVERR and sets STICKY bit 1, and no
job starts. CTRL.CLEAR ends the hold. A clear written while the failed job is
still active ends the hold at the end of the completion cycle, so a STATUS
read whose first access cycle is the next cycle shows HOLD clear, and a push
that acts in that cycle is accepted. A push without CLEAR in the completion
cycle is still refused. A clear with no hold has no effect.

4.3 Requests that meet
----------------------

The outcome of requests that meet on one resource is listed below.

============================================  =================================
Case                                          Outcome
============================================  =================================
push while the queue holds four               dropped, PSLVERR, STICKY bit 0
push in the cycle a failure is latched        refused as during the hold
push in the cycle a job starts, queue full    accepted: the pop frees an entry
staging write during a job                    affects only later pushes
abort while no job is active                  ignored: no failure, no hold
abort in the completion cycle of a job        ignored: the job is no longer
                                              active, and its record keeps its
                                              result
abort and an error in the same cycle          the result is ABORTED
abort while a failed job drains               the job keeps its result and
                                              failing address
R and B error responses latched in one cycle  CPL_ADDR holds the read burst's
                                              address
pop and a new record in the same cycle        both take effect. A pop of an
                                              empty FIFO has no effect, and
                                              the record stays
reset                                         see section 6
============================================  =================================

5 Memory formats
================

5.1 Images and flow
-------------------

Frames (level 0) are 8-bit luma, one byte a pixel, row-major, each row
starting at ``base + y * stride``. Pyramid levels 1 and up are stored as
16-bit little-endian samples, unsigned with 8 fractional bits (Q8.8), two bytes
a pixel. Software must allocate each pyramid buffer with the size given in
section 5.2. A flow word is 32 bits, u in bits 15:0 and v in bits
31:16, each signed with 7 fractional bits. Flow rows start at
``base + y * stride`` as well. Invariant records are 64 bits (see the
algorithm document, section 3.4).

5.2 Buffer layout
-----------------

``R16(n)`` is n rounded up to a multiple of 16. Level l has width ``W_l`` and
height ``H_l`` (``W_0 = W``, ``W_(l+1) = ceil(W_l / 2)``). The layout of the
pyramid and work buffers is listed below.

=============  =============================  ==================================
Buffer         Region                         Offset, stride and size
=============  =============================  ==================================
pyramid        level l, 1 <= l < PYR_LEVELS   stride ``R16(2 W_l)``, size stride *
                                              ``H_l``, levels packed in order
                                              from offset 0
work           invariant records              offset 0, stride ``R16(8 W_0)``,
                                              size stride * ``H_0``; level l uses
                                              stride ``R16(8 W_l)`` from offset 0
work           flow of level l >= 1           stride ``R16(4 W_l)``, size stride
                                              * ``H_l``, packed in order after
                                              the records, level 1 first
=============  =============================  ==================================

The prev and new frame buffers span ``stride * H`` bytes from their base, and
the output flow buffer ``FLOW_STRIDE * H``. Each pyramid buffer spans the sum
of its levels, ``R16(2 W_1) H_1 + ... + R16(2 W_(L-1)) H_(L-1)`` bytes for
PYR_LEVELS = L, which is zero for L = 1. At 1280x800 and three levels it is
512,000 + 128,000 = 640,000 bytes. The work buffer spans its records and
flow levels. A pyramid-only
descriptor uses no work buffer.

5.3 Windows
-----------

Each DMA stream gets the window of the region it serves, from its first row's
start to ``start + stride * rows``, computed in 33 bits. A burst whose first or
last byte lies outside its window is not issued and ends the job with
WINDOW_ERROR.

6 Reset
=======

Reset clears every control register, valid bit, counter, queue entry and
completion record, the staging registers, IRQ_ENABLE and the hold. RAM contents
and datapath registers are undefined after reset. While ``rst_ni`` is low,
PREADY and every AXI VALID and READY output are low. The first APB access may
start in the first cycle after reset ends, and its PREADY is then high in the
third.

7 Performance
=============

Every pass streams one pixel per clock once its read streams run at full
rate. A first pass can run slower where the warp misses its read cache, and a
pass over narrow rows is limited by the read bursts in flight. The rates that
software can rely on are listed below.

================================  ==============================================
Case                              Rate
================================  ==============================================
Rows of 256 bytes or more         One pixel per clock per pass, plus the fill
                                  and drain of the pass datapath
First pass, any flow field        At most ``max(R, 128) / 8 + 1`` cycles per
                                  pixel at one beat per clock of line-fill
                                  bandwidth, where R is the longest fill round
                                  trip of the pass in cycles (section 7.1), so
                                  17 while R is at most 128
Rows under 256 bytes              The bound of section 7.1
================================  ==============================================

The engine tracks motion within its capture range, which for three levels is
about 6.5 px of translation at level 0. Beyond it the flow is still computed
exactly as specified, but it departs from the true motion (Sungrebe-OF
Algorithm, section 4.4).

7.1 Rows under 256 bytes
------------------------

A read row under 256 bytes is one burst, because a burst never crosses a row
end. The read streams of such a pass are limited by the eight channel read
bursts in flight, and the pass datapath by one beat a clock. A job takes at
most the sum of the terms listed below, where L is the number of cycles from
an AR handshake to the first R beat of its burst, Lw the number from the last
W beat of a burst to its B handshake, W and H the level size, U the units of
the chain and S the active stages of the pass (Sungrebe-OF Microarchitecture,
section 3.1), and n the beats of the longest row burst of the read channels.

=============================  ===============================  ===============
Term                           Cycles                           Counted
=============================  ===============================  ===============
Descriptor check and layout    3 (PYR_LEVELS + 1) + 9           once a job
Read setup                     7                                every pass
Read return                    L + 5                            every pass
Second read stream             n + 1                            later pass
First warped sample            L + 8 n + 24                     first pass
Pixels                         max(W H + F, R, Rw)              level pass
Pixels and row ends            max(W H + 2 H, R, Rw)            pyramid pass
Pads                           (W + 1) U                        level pass
Chain latency                  21 S + 2, and 19 more in a       level pass
                               first pass
Replicated rows                (2 ceil(W_l / 2) + 1) r_l + 8    pyramid pass
                               for each stage l
Write tail                     16 + Lw + 5                      every pass
Pass change                    5, or 6 after the last pass      every pass
=============================  ===============================  ===============

The descriptor check issues one buffer product a clock into a multiplier of
three stages (Sungrebe-OF Microarchitecture, section 2). The read setup is the
command, the command register of the channel, the four steps of the burst
walker and the AR register. The read
return adds the R register, the beat buffer and the unpacker. In a later pass the first burst of one read channel returns behind
that of the other, because R beats come one a clock. In a first pass the first
warped sample needs its coarse rows, the warp pipeline, a line fill that waits
for a cycle with no channel request and returns behind up to eight channel
bursts, and the data stage.

Pixels are taken one a clock unless the reads or the writes are slower. N is
the number of read bursts of the pass, counting the bursts that a 4 KB
boundary splits, and B its read beats. Eight bursts are in flight, and a
burst holds its slot for L plus its beats and two cycles of turn-around (R
register and AR register), unless the R beats of eight bursts take longer.
The last round is delivered in at most 8 n beats and its last row is taken
one pixel a clock, so
``R = max((ceil(N / 8) - 1) max(L + n + 2, 8 n) + 8 n + W, B)``. For the
writes, with Nw bursts of at most nw beats and Bw beats in all,
``Rw = max(ceil(Nw / 8) (Lw + nw + 5), Bw)``. In a first pass a line-fill
beat takes its cache bank for a cycle (Sungrebe-OF Microarchitecture, section
5), so F is the number of line-fill beats of the pass. F is H times the beats
of an I2 row when every row of I2 is filled once, which holds while the
vertical spread of the flow over the rows being warped stays within the 16
rows of the cache. The first-pass terms also need the line fills to keep up
with the warp, as the first-pass rate above does: a round trip of at most
128 cycles for a four-beat fill, from its issue in the tag stage of the warp
unit to its last beat leaving the unit's response buffer (Sungrebe-OF
Microarchitecture, section 5). With a longer round trip the first pass is
bounded only by the first-pass rate above at that round trip.

The first-pass rate holds at any round trip R. The 32 fill tracking entries
hold 128 beats, each for one round trip, and a pixel needs at most 16 beats
and one retire slot, so a pixel takes at most ``max(R, 128) / 8 + 1``
cycles.

The pads follow the last pixel and need no read, so they are added to the
pixel time. The chain latency is one cycle in the input buffer of the head
(in a first pass, in the gradient unit), 21 cycles for each stage (the chain
register before it, its port register and 19 cycles of pipeline), 19 more
cycles for the gradient unit in a first pass and the output register. Each
pyramid stage l of input size W_l x H_l runs up to two right-edge slots
after its last input pixel, then r_l replicated rows below the frame, none
at an even H_l and one at an odd H_l, and six cycles of pipeline (Sungrebe-OF
Microarchitecture, section 6). The write tail covers the element buffer,
the packer, the AW register and the W beats of the last burst, then Lw. The
pass change is the done pulse, the wait for the last done and the two setup
cycles of the sequencer. After the last pass the
completion record is written five cycles after the last B handshake, and the
job's cycle count includes that cycle.

For the 64x64 three-level job of 16 iterations at a read latency of 100 and a
write latency of 20 (bus model latencies, L = 101 and Lw = 21 in the terms
above), the terms give 20,540 cycles, and the job takes 19,845 (``make test``,
``cycles_64x64_three_levels``).

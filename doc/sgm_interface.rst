.. =============================================================================
.. sgm_interface.rst : stereo engine ports, registers, descriptor and jobs
.. =============================================================================

=============================================
Sungrebe-OF Stereo Engine Interface Datasheet
=============================================

The stereo engine ``sgof_sgm_top`` turns a rectified pair of 8-bit frames
into a disparity map by semi-global matching. Software queues jobs through an
APB4 register port, the engine reads both frames once and writes the map once
through one AXI4 manager, and a level interrupt reports the end of each job.
The algorithm is given in the stereo engine algorithm document and the units
in the stereo engine microarchitecture document.

1 Ports
=======

The block has one clock and one synchronous active-low reset. Its ports have
the names, widths and timing of the optical-flow engine's ports, so that both
blocks sit on the same buses. The ports are listed below.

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

The build parameters are listed below. The result of a job depends only on
its descriptor, never on the build.

=========  ===================  =======  ===================================
Parameter  Range                Default  Sets
=========  ===================  =======  ===================================
MAX_WIDTH  320 to 1920          1280     line buffer and path RAM depth
MAX_DISP   64, 128              128      largest NDISP, path RAM width
=========  ===================  =======  ===================================

1.1 APB behaviour
-----------------

Every APB transfer has exactly one wait state, as in the optical-flow engine:
the setup cycle takes the address, the first access cycle forms PRDATA and
PSLVERR, and PREADY is high in the second access cycle, in which a write takes
effect. A read returns the registers as they are in the first access cycle. A
write with a PSTRB bit low leaves that byte unchanged. PSLVERR is raised for
an access outside the register map and for a refused push. While ``rst_ni`` is
low, PREADY is low.

1.2 AXI behaviour
-----------------

Every burst is INCR with AWSIZE and ARSIZE of 4 (16 bytes), at most 16 beats,
AWCACHE and ARCACHE 0011, and PROT, LOCK and QOS zero. No burst crosses a row
end or a 4 KB boundary. The left frame is read with ARID 0 and the right frame
with ARID 1, and every write uses AWID 0. Read data of the two IDs may return
in any order and interleave. A write burst is issued only when all of its data
is buffered, and W beats follow AW order. At most eight read bursts and eight
write bursts are outstanding. Every AXI VALID and READY output is low while
``rst_ni`` is low.

2 Registers
===========

All registers are 32 bits wide at word-aligned offsets. The register map is
listed below. Offsets not listed read as zero, ignore writes and raise
PSLVERR.

======  ==============  ======  ===========================================
Offset  Name            Access  Description
======  ==============  ======  ===========================================
0x000   ID              RO      0x5347_534D
0x004   CONFIG          RO      Build parameters
0x008   CTRL            WO      Push and abort commands, read 0
0x00C   STATUS          RO      Engine state
0x010   STICKY          W1C     Refused-push flag
0x014   IRQ_STATUS      W1C     Interrupt causes
0x018   IRQ_ENABLE      RW      Interrupt mask, reset 0
0x020   CPL_INFO        RO      Head of the completion FIFO
0x024   CPL_ADDR        RO      First failing address of the head record
0x028   CPL_CYCLES      RO      Cycle count of the head record
0x02C   CPL_POP         WO      Any write pops the head record
0x040   LEFT_BASE       RW      Left frame
0x044   LEFT_STRIDE     RW      Left frame stride in bytes
0x048   RIGHT_BASE      RW      Right frame
0x04C   RIGHT_STRIDE    RW      Right frame stride in bytes
0x050   OUT_BASE        RW      Disparity map
0x054   OUT_STRIDE      RW      Disparity map stride in bytes
0x058   SIZE            RW      Bits 15:0 width, 31:16 height
0x05C   MATCH           RW      NDISP, P1, P2, LR_MAX and LR_EN
0x060   TAG             RW      Bits 15:0 software tag
======  ==============  ======  ===========================================

The registers from 0x040 to 0x060 are the staging registers. They reset to
zero and are not used by a job until they are pushed. Bits outside the fields
of MATCH and TAG read as zero, and so do bits 31:3 of IRQ_ENABLE. The fields
of CONFIG, CTRL, STATUS, STICKY, IRQ_STATUS, IRQ_ENABLE, MATCH and CPL_INFO
are listed below.

============  ======  =====================================================
Register      Bits    Field
============  ======  =====================================================
CONFIG        7:0     MAX_DISP
CONFIG        26:16   MAX_WIDTH
CTRL          0       PUSH: copy the staging registers into the queue
CTRL          1       ABORT: end the active job and empty the queue
STATUS        0       BUSY: a job is active
STATUS        4:2     queued descriptors, 0 to 4
STATUS        7:5     completion records, 0 to 5
STICKY        0       a push found the queue full
IRQ_STATUS    0       DONE: a job ended done
IRQ_STATUS    1       ERROR: a job ended invalid, bus error or window error
IRQ_STATUS    2       ABORT: a job ended aborted
IRQ_ENABLE    2:0     enables of IRQ_STATUS bits 2:0
MATCH         7:0     NDISP
MATCH         14:8    P1
MATCH         22:16   P2
MATCH         25:24   LR_MAX
MATCH         28      LR_EN: left-right check enabled
CPL_INFO      15:0    tag
CPL_INFO      18:16   result
CPL_INFO      31      valid: the completion FIFO is not empty
============  ======  =====================================================

When PUSH and ABORT are written at once, the abort acts first and the pushed
descriptor enters the emptied queue. ``irq_o`` is high while any bit of
IRQ_STATUS AND IRQ_ENABLE is set. It follows IRQ_STATUS AND IRQ_ENABLE two
cycles after the cycle in which either changes, which is a completion, a
write-one-to-clear or an IRQ_ENABLE write. A cause that is set and cleared in
the same cycle stays set. CPL_ADDR, CPL_CYCLES and the tag read zero when the
FIFO is empty, and CPL_POP on an empty FIFO has no effect.

3 Descriptor
============

A descriptor is the content of the staging registers at the push. A
descriptor that breaks any of the constraints below is invalid:

* NDISP is a multiple of 16 from 32 to MAX_DISP;
* the width is at least NDISP and at most MAX_WIDTH;
* the height is at least 8 and at most 4095;
* P1 is at least 1 and P2 is at least P1 (both are at most 127 by their
  field width);
* every base address and stride is a multiple of 16;
* LEFT_STRIDE and RIGHT_STRIDE are at least the width, OUT_STRIDE at least
  twice the width;
* no buffer (section 5) ends past 2^32.

The map buffer must not overlap the left or the right frame buffer. This rule
is not checked, and the result of a job that breaks it is undefined.

4 Jobs
======

4.1 Normal operation
--------------------

Software writes the staging registers and then writes CTRL.PUSH. The queue
holds up to four descriptors. A job starts in a cycle when the engine is not
busy, the queue is not empty and the completion FIFO has fewer than five
records, each taken as it stands at the start of that cycle. A job pushed to
an idle engine therefore starts in the cycle after its push, and a queued job
starts in the cycle after the completion record of the job before it. At the
start the head descriptor is copied to the shadow and popped, and STATUS.BUSY
rises. A job is active from that cycle up to the cycle its completion record
is written, which it excludes. A STATUS read whose first access cycle is a
job's start cycle shows BUSY high and still counts the job as queued. One whose
first access cycle is the completion cycle shows BUSY low and does not yet
count the record. Writes to the staging registers during a job affect only
later pushes.

The engine reads both frames once, row by row, and writes the disparity map
row by row, the even rows and the odd rows as two streams. The job ends when
every write of the map has been acknowledged. Its completion record is written
to the completion FIFO four cycles after the last B handshake, with the tag,
the result, the first failing address and the job's cycle count, which is the
number of cycles from the start cycle to the completion cycle, inclusive. The
matching IRQ_STATUS bit is set in the same cycle.

4.2 Results and failures
------------------------

The job results are listed below.

=====  ============  =========================================================
Code   Result        Cause
=====  ============  =========================================================
0      DONE          the whole map was written
1      INVALID       the descriptor breaks a constraint of section 3
2      BUS_ERROR     SLVERR or DECERR on R or B
3      WINDOW_ERROR  a burst would leave its buffer's window
4      ABORTED       CTRL.ABORT accepted while the job was active
=====  ============  =========================================================

An invalid job issues no memory traffic and writes its record six cycles
after its start, so its cycle count is 7.

A bus or window error ends the job. An error response is latched two cycles
after the R beat that carries it or after the B handshake, and an abort
written up to and including that cycle ends the job ABORTED instead. From the
sixth cycle after the failing response no burst starts. The job waits for
every outstanding burst (an issued write burst always completes its W beats),
clears the datapath and writes its record. The first failing address is the
address of the burst that failed, or zero for DONE, INVALID and ABORTED, and
later errors of the same job are ignored. A job that ends INVALID, BUS_ERROR
or WINDOW_ERROR leaves the queue as it is, and the next queued job starts as
usual, because no stereo job reads another job's output.

An abort written while a job is active ends that job ABORTED and empties the
queue in the cycle of the write. The job drains as after an error and writes
its record. An abort written while no job is active empties the queue and
writes no record. After an error or an abort, the record is written at most
seven cycles after the job's last R beat or B handshake, or after the latch of
the error or the abort write if that is later.

4.3 Requests that meet
----------------------

The outcome of requests that meet on one resource is listed below.

============================================  =================================
Case                                          Outcome
============================================  =================================
push while the queue holds four               dropped, PSLVERR, STICKY bit 0
push in the cycle a job starts, queue full    accepted: the pop frees an entry
push and abort in one CTRL write              the queue is emptied, then the
                                              push enters it and runs after
                                              the aborted job's record
abort in the completion cycle of a job        the record keeps its result, the
                                              queue is emptied, no record more
abort and an error in the same cycle          the result is ABORTED
a second abort while the job drains           the job stays ABORTED, and the
                                              queue is emptied again
abort while a failed job drains               the job keeps its error result,
                                              and the queue is emptied
pop and a new record in the same cycle        both take effect. A pop of an
                                              empty FIFO has no effect, and
                                              the record stays
staging write during a job                    affects only later pushes
reset                                         see section 6
============================================  =================================

5 Memory formats
================

Frames are 8-bit luma, one byte a pixel, row-major, row y starting at
``base + y * stride``. The disparity map holds one 16-bit little-endian word a
pixel, row y starting at ``OUT_BASE + y * OUT_STRIDE``. A word is
``16 d + offset``, the disparity in 1/16 px, or 0xFFFF for an invalid pixel.
Bytes of a map row past ``2 W`` are never written. Reads move whole 16-byte
beats, so up to 15 bytes past W of a frame row can be read, and they are not
used.

The left and right buffers span ``stride * H`` bytes from their base, and the
map ``OUT_STRIDE * H`` bytes. Each stream is checked against the window of its
buffer, from its base to ``base + stride * H`` computed in 33 bits, and both
map streams use the map's window. A burst whose first or last byte lies
outside its window is not issued and ends the job with WINDOW_ERROR.

6 Reset
=======

Reset clears every control register, valid bit, counter, queue entry and
completion record, the staging registers and IRQ_ENABLE. RAM contents and
datapath registers are undefined after reset. While ``rst_ni`` is low, PREADY
and every AXI VALID and READY output are low. The first APB access may start
in the first cycle after reset ends.

7 Performance
=============

The datapath works on 16 disparities per clock, so a pixel takes
``G = NDISP / 16`` clocks. Rows are taken in pairs, and a step of one pixel of
each row takes 2G clocks. The odd row runs K = 8 pixels behind the even row,
so a frame takes ``2G * max(ceil(H/2) W, floor(H/2) W + 8)`` clocks of steps
when memory keeps up, plus the time to read the first five rows before the
first step and the pipeline depth at the end. The engine reads each frame
byte once and writes each map word once, four bytes per pixel in all.

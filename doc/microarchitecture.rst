.. =============================================================================
.. microarchitecture.rst : units, passes, flow control and RAMs
.. =============================================================================

==================================
Sungrebe-OF Microarchitecture
==================================

1 Units
=======

``sgof_top`` has flat ports and instantiates the units below, connected by
SystemVerilog interfaces with modports. Shared types are in ``sgof_pkg``.

============  ==================================================================
Unit          Contents
============  ==================================================================
sgof_regs     APB4 registers, staging, descriptor queue, shadow, completion
              FIFO, interrupts, failure hold
sgof_seq      validation, level geometry, buffer layout and windows, pass
              schedule, DMA commands, pass completion, drain
sgof_dma      AXI4 manager: two 2-D read channels, the line-fill port, three
              2-D write channels, window check
sgof_pyr      PYR_LEVELS-1 cascaded filter and decimate stages
sgof_warp     coarse flow upsampling, sample positions, tiled read cache of I2,
              bilinear interpolation
sgof_grad     I1 and warp line buffers, gradients, invariant terms,
              ``sgof_recip``, head of the first pass
sgof_iter     NUM_STAGES ``sgof_iter_stage`` instances, head of later passes,
              output select
sgof_route    stream routing between the DMA channels and the units by pass
              kind, and the write credit counters
============  ==================================================================

The interfaces between units are listed below.

=================  ==============================================================
Interface          Use
=================  ==============================================================
sgof_job_if        regs to seq: job start, shadow descriptor, abort; seq to
                   regs: failure, completion record
sgof_pass_if       seq to every datapath unit: pass start, flush and
                   configuration (``pass_cfg_t``)
sgof_dma_cmd_if    seq to one DMA channel: a 2-D command, and its done pulse
sgof_dma_ctl_if    seq to DMA: stop; DMA to seq: idle and error report
sgof_stream_if     DMA read channel to a consumer, valid/ready elements with
                   end-of-row and end-of-frame flags
sgof_wr_if         producer to a DMA write channel, elements with credit return
sgof_fill_if       warp cache to the DMA line-fill port
sgof_warp_if       warp to grad: warped sample and initial flow, valid/ready
sgof_beat_if       grad to iter, and between stages: non-stalling beats
=================  ==============================================================

2 Passes and channels
=====================

Before the first pass of a job the sequencer checks the descriptor and lays
out the buffers. The fields are checked in the cycle after the job is taken.
The 3 (PYR_LEVELS + 1) buffer products, the three frame sizes and the record,
pyramid and flow sizes of every level, are then issued one a clock into
``sgof_seq_mul``. It forms each 32 x 12 bit product in three pipeline stages,
which register the operands, two 16 x 12 bit partial products and their sum.
The buffer ends are checked in the cycle after the last product, and the
first pass starts 3 (PYR_LEVELS + 1) + 9 cycles after the job is taken, 21
cycles at three levels. A descriptor that fails a field check forms no
product.

The sequencer runs the passes of a job in order and never overlaps them. At
the start of a pass it broadcasts ``pass_cfg_t`` with a one-cycle ``start``
and sends one command to each channel the pass uses. The configuration is
loaded only with that start, so a start that a failure cancels leaves it as
it was. Between passes and while idle ``cfg.kind`` is ``PassNone`` and the
other fields keep their values. After a failure the kind is kept until the ``flush`` cycle, because
the datapath still holds beats during the drain. The pass ends when every
read command has delivered its last element and every write command has
received the B response of its last burst, each signalled by one ``done``
pulse. The use of the channels is listed below.

==========  ===================  =====================  ==========================
Channel     Pyramid pass         First pass, level l    Later pass, level l
==========  ===================  =====================  ==========================
R0          new frame, 1 B       I1 level l, 1 or 2 B   flow level l, 4 B
R1          unused               coarse flow l+1, 4 B   records, 8 B
                                 (when l < L-1)
fill        unused               I2 level l lines       unused
W0          new level 1, 2 B     flow level l, 4 B      flow level l, 4 B
W1          new level 2, 2 B     records, 8 B (P>1)     unused
W2          new level 3, 2 B     unused                 unused
==========  ===================  =====================  ==========================

Level 0 of an image is read in 1-byte elements, and levels 1 and up in
2-byte Q8.8 samples.

``sgof_route`` connects R0 to ``sgof_pyr``, ``sgof_grad`` or ``sgof_iter``,
R1 to ``sgof_warp`` or ``sgof_iter``, W0 to ``sgof_pyr`` or ``sgof_iter``, W1
to ``sgof_pyr`` or ``sgof_grad``, and W2 to ``sgof_pyr``, by ``cfg.kind``.

A read element stream carries one element per handshake, right-aligned in
64 bits, with ``eol`` on the last element of a row and ``eof`` on the last of
the command. A write element stream takes one element per ``valid``. The
channel returns one ``credit_ret`` pulse for every element that leaves its
buffer. The buffer holds ``WrCredits`` (256) elements, and a producer holds
that many credits at the start of a pass. ``valid`` while the buffer is full
is an overrun and is caught by an assertion.

3 Pass datapath
===============

3.1 Beats and pads
------------------

From the head of ``sgof_grad`` (first pass) or of ``sgof_iter`` (later passes)
to the write channels the datapath is a non-stalling pipeline of beats
(``beat_t``: pad flag, flow word, invariant record). Bubbles are allowed, and
nothing in it stalls.

The gradient unit and every Jacobi stage emit the result of pixel ``n-(W+1)``
when beat ``n`` arrives, counting every beat of the pass from 0, pads
included. A unit emits nothing for its first W+1 beats, a real beat for each
of the next W*H beats, and a pad beat for each beat after that. The head sends
the W*H pixels in raster order and then ``(W+1) * U`` pad beats, where U is
the number of units in the chain: one plus the active stages in the first
pass, the active stages in a later pass. The last active stage therefore emits
exactly W*H real beats and no pad.

3.2 Admission and credit
------------------------

A write element leaves the chain a fixed number of cycles after the beat that
pushes it out, and never before. The head therefore takes credit per beat,
not per pixel. It counts every beat of the pass from 0, pads included. Beat n
pushes out a W0 element when ``(W+1) * U <= n < (W+1) * U + W*H``, and in a
first pass with records it pushes out a W1 element when
``W+1 <= n < W+1 + W*H``. Such a beat is admitted only while the head holds a
credit of that channel, and takes it. Other beats need no credit. A real
pixel is admitted only when its inputs are valid as well. At most one beat is
admitted per clock.

``sgof_route`` keeps one counter per channel, loaded with ``WrCredits`` (256)
at every pass start and flush, and gives the head ``flow_credit_ok`` and
``rec_credit_ok``. The grant and the take pass through registers (section
7.5), so the router raises a grant only while its counter holds at least
``CreditSpare`` (4) credits, one for every take that can still be on its way.
Because a credit is held only for the latency of the chain
(about 170 cycles with eight stages) plus the time an element waits in the
channel buffer, 256 credits sustain one pixel per clock.

3.3 Stages
----------

Stage k (0-based) of a pass with ``iter_base`` b runs iteration ``b + k + 1``
of the level and uses it for the dither. Stages at or beyond
``active_stages`` receive no valid beat, so their RAM enables and operand
registers stay still. The output of the last active stage is selected by one
multiplexer into W0.

Every stage holds a window of two full rows plus three pixels of flow and a
delay line of W+1 invariant records, in its own RAMs.

A stage takes its beats, its pass control and its iteration number through
registers at its ports, so no port reaches a line RAM pin. It runs one cycle
behind its ports and emits the output beat of an input beat 20 cycles after
that beat reaches its port, 19 cycles of pipeline and the port register. The
rest of the unit drives every stage input from a register, the head beat of
a later pass included, so a beat takes 21 cycles from the input of one stage
to the input of the next. With S active stages, the flow word that a beat
pushes out of the last stage leaves the output register of the unit
21 S + 1 cycles after the beat is admitted at the head or arrives from the
gradient unit. Beats still move one a clock with no bubble, because every
register of the chain loads on each valid beat. The stream buffers at the
head add one cycle before a later pass admits its first pixel.

4 Memory system
===============

A channel command gives the base, the stride, the row length in elements, the
row count, the element size and the window. The element size is coded as the
base-2 logarithm of its bytes (``Elem1`` to ``Elem8`` for 1, 2, 4 and 8
bytes), and an element is right-aligned in the 64-bit ``data`` of
``sgof_stream_if`` and ``sgof_wr_if``, so a 2-byte element sits in
``data[15:0]``. A read channel delivers one element per clock and a write
channel accepts one per clock at every size and row length. Every row starts
16-byte aligned. Bursts are INCR of at most 16 beats and never cross a row end
or a 4 KB boundary. The last beat of a row carries only the bytes of the row
(WSTRB for writes), and a row may end inside a beat at any element size. Every
burst, fills included, is checked against the window of its command before it
is issued.

A read burst is issued only when its channel buffer has space reserved for all
of its beats, and a write burst only when all of its beats are buffered. The
buffers and the limits on outstanding bursts are listed below.

======================  ================  ====================================
Resource                Size              Shared by
======================  ================  ====================================
Read beat buffer        128 beats         one read channel
Write element buffer    256 elements      one write channel (``WrCredits``)
Write beat buffer       32 beats          one write channel
Channel read bursts     ``MaxRdOut``      R0 and R1 (8 bursts)
Fill bursts             ``MaxFillOut``    fill port (32 bursts)
Write bursts            ``MaxWrOut``      W0, W1 and W2 (8 bursts)
======================  ================  ====================================

R0 and R1 take the AR channel in round-robin order. A fill that waits behind
a channel burst takes the next slot, so the channels and the fill port
alternate while both request. Fills never take one of the ``MaxRdOut`` slots
of the channels, and a channel requests only while one of them is free. A
slot is free again in the cycle in which the last beat of its burst is in the
R register, so with ARREADY high the next burst on that slot takes its AR
handshake two cycles after the last R beat of the one before. The two cycles
are the R register and the AR register, which the chip ports need. The
wait of a request is counted in free cycles of the AR register, which are
the cycles in which it is empty or ARREADY is high, and so every cycle while
ARREADY stays high. The maximum waits are listed below, and the DMA checker
asserts both.

=================================  ===============  ============================
Request                            Maximum wait     Bursts issued ahead of it
=================================  ===============  ============================
Fill burst                         1 free cycle     one channel burst
Channel burst                      3 free cycles    two fill bursts and one of
                                                    the other channel
=================================  ===============  ============================

The fill port takes requests for one to four whole beats of one I2 row, at a
16-byte aligned address, checks them against the window of the fill command
and returns the beats in request order with ``rsp_last`` on the last beat of
each request. The element size of the I2 level is the concern of the cache,
not of the port. A fill request that crosses a 4 KB boundary is split into two
bursts, and ``rsp_last`` marks only the last beat of the request. Fill beats
are not buffered in the DMA. Each is passed to the cache one clock after it
arrives on R, so the cache must reserve the destination of a request before
it sends it and hold ``rsp_ready`` high from the acceptance of any request to
its last beat. An assertion in the DMA checker enforces this rule. A bus error
on a fill burst is reported with the burst address, and its beats are still
delivered until the sequencer stops the job.

The DMA registers ``stop`` on entry, so it acts one cycle after the port.
From then on the DMA issues no new burst and discards the rest of every
command, so a burst can still be loaded into the AR or AW register in the
first cycle of ``stop`` and shows a new VALID in the second. The sequencer
withdraws a command the DMA has not yet taken at its port, and a command that
waits in the command register of its channel is dropped. A write channel
drops elements that arrive during the stop without returning credit. The DMA
completes every outstanding burst, drops the read data, and raises ``idle``
from a register in the cycle after nothing is outstanding. A channel keeps
discarding until its own bursts have completed, even if ``stop`` is released
earlier. A burst loaded in the first cycle of ``stop`` comes from a channel
that is busy in that cycle, so ``idle`` is low for it.

An error is reported on ``err_valid`` with its kind and burst address, one
error a cycle, lowest source first. A bus error on R is reported in the second
cycle after the R handshake of its first failing beat, and a bus error on B in
the second cycle after its B handshake. The sequencer raises ``stop`` in the
next cycle, and the DMA acts on it one cycle later. The last burst after a
failing response can therefore start in the fourth cycle after it, one cycle
inside the five that the interface datasheet allows (Sungrebe-OF Interface
Datasheet, section 4.2).

Every port of the DMA toward another unit is registered in the DMA, as
listed below.

==================  ==========================================================
Port                Register in the DMA
==================  ==========================================================
``stop``            one flop, which every use of the stop reads
Commands            a command register per channel, with a ready flop that is
                    high only while the channel is free
Read streams        a two-entry skid buffer (``sgof_skid``) after the
                    unpacker, with valid and ready from flops
Write streams       valid and data into flops, and a ready flop made from the
                    buffer room of the next cycle
Fill requests       a two-entry skid buffer in front of the split stage
Fill responses      the response register behind the R register
``done``, ``idle``  flops
Error report        flops
Credit returns      flops
==================  ==========================================================

A channel takes its command from the command register in the cycle after the
port handshake, which adds one cycle from a command to the start of its
channel. The port ready rises one cycle after the channel becomes free. A
write channel keeps elements that arrive from the cycle in which it takes its
command. Because a producer holds no more credits than the buffer has room,
the registered ready is high whenever the producer holds a credit. The read
streams and the write streams keep one element per clock, and the fill port
one beat per clock.

No input of the DMA from another unit reaches a RAM pin. A write channel
registers each element as it arrives and writes it into its element buffer in
the next cycle, the fill port writes the entry of a burst in the cycle after
its grant, and ``stop`` gates no RAM enable. The RAM enables of a buffer are
asserted only for a beat or element that is valid, and never while its channel
has no active command. A read channel holds its beat buffer clear while it
discards, so the read data of a stopped command is never written. A write
channel may still read its beat buffer while it discards, because the W beats
of bursts already on AW must be sent. The DMA checkers assert these rules for
every buffer.

5 Warp and the read cache
=========================

For each pixel in raster order the warp unit forms the initial flow from two
buffered coarse rows, adds it to the pixel position, splits the result into
texel indices and fractions and clamps the four indices (algorithm document,
sections 3.1 and 3.2).

The cache holds lines of 64 bytes of one I2 row: 64 texels at level 0, where
a texel is one byte read as 256 times its value, and 32 texels of 16-bit Q8.8
at levels 1 and up. It is direct-mapped, with the set taken from the row
modulo 16 and the line's column index, so it holds 16 rows of
``ceil(MAX_WIDTH / 64)`` lines (20 KB at MAX_WIDTH 1280). The data RAM has
four banks by row parity and 16-byte word parity, so the 2x2 texels of a
pixel are read in one clock. All tags are invalidated at the start of every
first pass.

A pixel reads up to four lines, two rows by two line columns. The tag stage
registers the lookup of all four and then serves each line in one of the ways
listed below, one fill per clock. The pixel is pushed into a latency FIFO of
128 entries in the cycle its last fill is issued.

=========================================  ==================================  =======
Line state                                 Action                              Beats
=========================================  ==================================  =======
hit                                        read from the cache                 0
miss, set read by no queued request        line fill, tag replaced             1 to 4
miss, set read by a queued request         side fill into the request's slot   1 or 2
=========================================  ==================================  =======

Each set counts the queued requests that read it from the cache. A line fill
is issued only while that count is zero, so a line is never overwritten while
a queued request refers to it. A conflicting miss costs a side fill instead of
a wait for the FIFO to drain. The side fill reads only the words of the line
that the pixel needs, the word of xa through the word of xb, into the side
slot of the request's FIFO entry. Side slots are four banks of 128 words
beside the cache banks, with the same row and word parity, so the 2x2 read
stays conflict-free with any mix of cache and side words. The slot of request
n is written only after request n-128 has retired. A line fill stops at the
row end.

The fill port carries at most ``MaxFillOut`` (32) fills, each of one to four
beats of one row from a 16-byte aligned address, returned in order. A fill is
counted from its issue in the tag stage to its last beat, so its destination
is reserved before the request reaches the port. The data stage at the FIFO
head waits until the fills issued up to its request have been written, reads
one word from each bank it needs and interpolates. A fill beat takes its bank
for the cycle.

Every port of the unit is registered on its own side. The unit runs one
cycle behind the sequencer, and the input buffers open from the next state of
the first-pass flag, as in the other units. Each skid buffer (``sgof_skid``)
has a flop valid and a flop ready and keeps one transfer per clock. The
registers and the latency each one adds are listed below.

====================  ==============================================  ==========
Port                  Register                                        Latency
====================  ==============================================  ==========
pass control          ``sgof_pass_reg``                               1 cycle
coarse flow           skid buffer, open in first passes with coarse   none
                      flow, in place of the two-entry input FIFO
fill request          skid buffer after the last address sum, in      none
                      place of the request register
fill response         skid buffer of 129 bits                         1 cycle
warped samples        skid buffer after the result FIFO               1 cycle
====================  ==============================================  ==========

The fill request buffer is cleared by the flush input itself, a cycle ahead
of the rest of the unit. The DMA leaves its stop in the cycle after the
flush, and a request still held in the buffer would otherwise be taken into
the next pass. ``rsp_ready`` is low only during reset and for one cycle
after each pass start or flush. The response buffer never holds a beat back, because every
beat finds its fill at the head of the tracking queue, and the unit checker
asserts this.

A pixel needs at most four fills and 16 beats. The round trip of a fill runs
from its issue in the tag stage to the cycle its last beat leaves the
response buffer, which is the time it holds one of the ``MaxFillOut``
tracking entries. The 32 entries hold 128 beats, so at one beat per clock of
fill bandwidth and a round trip of at most 128 cycles for a four-beat fill
with no other fill ahead of it, the first pass takes at most 17 cycles per
pixel: 16 beats and one retire slot. The unit itself takes 6 cycles of that
round trip, 5 from the issue to the port and one in the response buffer,
and the three beats after the first take 3 more. The figure therefore holds
while the DMA and the memory return the first beat of a fill at most 119
cycles after the request handshake at the fill port. A round trip of R
cycles above 128 raises the bound to R / 8 + 1 cycles per pixel, and keeping
17 would take R / 4 tracking entries and as many fill bursts in the DMA.
A request is pushed into the latency FIFO in the cycle its last fill is
issued, so the 128 entries also let the tag stage run on at one pixel per
clock while the head waits up to 128 cycles for its fills.

In the warp unit tests at 100 cycles of fill latency the shortest port
latency is 101 cycles and the shortest round trip of a four-beat fill is 110
cycles (``make test``, test ``warp_rough_cycles``). That is the shortest
only, and it does not show that every round trip stays within the 128 that
the figure assumes. The table below lists the measured first-pass cycles per
pixel of the warp unit at 100-cycle fill latency. The first two rows use the
coarse flow that the bit-exact model computes for two scenes at 1280x800
(``make perf``, tests ``warp_flow_perf_rotate_4deg`` and
``warp_flow_perf_noise_pair``). The last two use random flow over a band of
16 or 64 rows in a 640x48 frame at level 0 and a 320x48 frame at level 1
(``make test``, tests ``warp_rough_cycles``, ``warp_level1_rough_cycles`` and
``warp_rough_wide_cycles``).

==========================  =======  =======  =======
Flow                        Level 0  Level 1  Level 2
==========================  =======  =======  =======
rotation 4 deg              1.049    1.078    1.074
independent noise frames    1.035    1.078    1.074
random, 16-row band         1.047    1.094    --
random, 64-row band         2.951    --       --
==========================  =======  =======  =======

6 RAMs
======

Every RAM is single-port with no write mask and is instantiated through
``sgof_ram_sp``. A RAM that serves one stream at one pixel per clock stores
pairs of stream-consecutive pixels, writes one word every two beats and reads
on the other beats, prefetching one beat early where the row length makes the
parities collide. Column-pair addressing is not used, because at odd widths it
falls one access behind per row. The pyramid stages store pairs of
horizontal row sums, which arrive at most every second slot, so their
per-row pairs lose no access at odd widths. A pyramid stage spends one or
two extra slots at the end of every row, so level 0 is taken at slightly
under one pixel per clock. Every write is a whole word, and the enable
is asserted only for a valid pixel, which in a pyramid stage is an admitted
slot. The gradient unit skips the row writes of pad beats whose pair holds no
pixel of the frame. Read data is valid only in the cycle after the read,
because a macro output changes on a write and is not held while the RAM is
idle, so a unit that uses it later captures it in that cycle. Multiplier
operand registers load only for a valid pixel. The latency FIFO of the cache
and the queue of outstanding fill bursts in the DMA use ``sgof_ram_1r1w``.

Pyramid stage l filters level l into level l+1. Stage 0 takes the frame
bytes, so its row sums are 12 bits wide and it writes level 1 exactly, without
rounding. The other stages take Q8.8 samples, have 20-bit row sums and round
by ``(S + 128) >> 8``. Every stage writes 16-bit Q8.8 samples. The gradient
unit widens the I1 bytes of level 0 to Q8.8 on entry, so its row RAM holds a
16-bit I1 and a 16-bit J sample of every pixel at every level. The line RAMs
of the two units are listed below, with W standing for MAX_WIDTH and the sizes
given at MAX_WIDTH 1280. Stage l is present for l < PYR_LEVELS-1.

=========================  =====  ===================  ====  =====================
RAM                        Count  Words                Bits  At MAX_WIDTH 1280
=========================  =====  ===================  ====  =====================
pyramid stage 0 lines      4      ceil(W/4)            24    4 x 320 x 24
pyramid stage l lines      4      ceil(ceil(W/2^l)/4)  40    4 x 160 x 40 (l = 1),
                                                             4 x 80 x 40 (l = 2)
gradient I1 and J row      1      ceil(W/2)            64    640 x 64
gradient flow row          1      ceil(W/2)            64    640 x 64
=========================  =====  ===================  ====  =====================

A pyramid word holds the row sums of two output columns, and a gradient word
the samples or flow words of two consecutive pixels.

A stage of input size W x H forms output row r in input row 2r + 2, where the
lowest tap of the filter arrives. It forms the last output row one input row
earlier, with the taps below the frame taken from the bottom row, so it runs
input rows 0 to 2 ceil(H/2) - 1. At an odd H the last of these rows is past
the frame, takes no input and repeats the bottom row from line 0. After its
last input pixel a stage runs the one or two right-edge slots of that row,
and at an odd H one more row of 2 ceil(W/2) + 1 slots. Its last output
reaches its FIFO six cycles after the last of these slots. The last output
row is not clamped at the top, so a stage needs at least three input rows,
and every valid descriptor gives it 31 or more.

7 Physical design
=================

The engine is synthesized and laid out with the stock OpenROAD flow scripts on
the ASAP7 platform. Every run takes its settings from the one flow
configuration (``syn/config.mk``) and the one constraint file
(``syn/constraints.sdc``) of the repository, summarized below.

=====================  ========================================================
Setting                Value
=====================  ========================================================
Clock                  2083 ps (480 MHz), 50 ps uncertainty
Port delays            600 ps max on every port, 50 ps min on inputs and 0 ps
                       min on outputs, from the clock at a flop of the design
Frontend               slang, hierarchical synthesis, ABC for cell mapping only
Corners                WC (RVT slow libraries) and BC (RVT fast libraries)
Placement              40 % core utilization (pyramid unit 25 %, rest of the
                       iteration unit 20 %, router 8 %), density 0.55
Macros                 8 um apart, no rows within 4 um left and right
Clock tree             one tree for macro and register clock pins
Hold repair            5 ps margin
RAM macros             single-port fakeram and register-file macros
=====================  ========================================================

7.1 Builds
----------

Three builds are run by the targets below. The gate-level run uses the
one-level build, because a one-level job needs PYR_LEVELS 1.

============  ==============  ===================================================
Target        Build (W/S/L)   Run
============  ==============  ===================================================
make synth    1280/8/3        synthesis, slow-corner timing with ideal wires
make pnr      320/2/3         unit layouts from floorplan to routing, WC and BC
make top_sta  320/2/3         assembled design from the unit layouts, WC and BC
make gate     320/2/1         synthesized netlist runs one job in Icarus
============  ==============  ===================================================

Before placement only data pins are timed, because the reset is not buffered
until the layout. ``make synth`` lists every endpoint with less than 208 ps
(10 % of the period) of setup slack, grouped by the units of its start and
end points. ``make pnr`` passes when every net is routed, the router reports
no DRC violation, every cell reaches both supply nets of the power grid and
no setup or hold slack is negative at either corner.

7.2 Unit layouts
----------------

The reduced build synthesizes to about 218,000 cells. Detailed routing of the
warp unit alone peaked at 18.3 GB (45,000 cells, on an earlier RTL) and 18.7 GB (48,532 cells, section 7.4), so the build cannot be routed
in one piece on the 23 GB build machine, and it is laid out unit by unit. Each
unit sits behind a wrapper that only turns its interface ports into flat
ports, and is laid out from the same configuration and constraints as the
whole design. The iteration unit is laid out in two parts. Its stages are
identical, so one stage is laid out for all of them (28,211 cells at
NUM_STAGES 2 on an earlier RTL), and the rest of the unit is laid out apart. The rest holds the
later-pass head, the stage chain and the output select (``sgof_iter_head``),
with the inputs and outputs of every stage as its ports.

Every unit port gets the 600 ps budget of a chip port. Port delays are taken
from the clock at one flop of the unit (the first flop that the timer lists).
The chip clock tree is balanced, so the flops beyond a port see the clock at
about the same time, and both halves of a path between units start from the
same edge at every corner. A fixed latency for the port clock cannot do this,
because the insertion delay of a unit is about twice as long at the slow
corner as at the fast one.

The minimum delays are one hold contract between two units laid out apart.
An input assumes that its data changes no earlier than 50 ps after the edge,
and an output has a minimum delay of 0 ps, so the hold check at the output,
which adds the 50 ps clock uncertainty, makes the driving unit guarantee
exactly that. A path between two units then keeps one 50 ps uncertainty for
the skew between their clock trees, as a path inside a unit does. Minimum
delays of 50 ps at both ends, as before, left such a path covered by neither
side. A contract of 0 ps at both ends was tried first and dropped, because it
spends the uncertainty twice and the router, which is nearly all ports, ran
into the flow's limit on hold buffers in CTS (721 buffers, -36.4 ps left).

``syn/pnr_sta.tcl`` times each finished layout against the constraint file
of the repository, with the extracted parasitics, and lists the worst paths
from and to the ports that face another unit.

The assembled design is timed by ``make top_sta``. ``syn/top_netlist.py``
elaborates sgof_top with the unit modules as black boxes and writes it out as
a netlist in which every unit instance is the flat wrapper that was laid out,
connected bit by bit as in sgof_top. Logic that sgof_top holds outside its
units would be mapped to library cells and kept, but sgof_top holds only the
interface wiring, so the netlist has no cells of its own. The netlist is read
back with the wrappers and compared net by net with sgof_top before it is
used. For this check the wrappers are elaborated with the parameters of the
build, as for their layouts, because the netlist carries no parameter
overrides (OpenSTA cannot read them) and would otherwise give each wrapper
the package defaults. ``syn/top_sta.tcl`` reads the WC and BC libraries with
the RAM macros, the routed netlist of every unit and the top netlist, links
the top and reads each unit's extracted parasitics into its instance (the
stage layout once per stage). The constraint file of the repository is read as for a unit, so the
chip ports keep their budgets, and the clocks are propagated through the
trees of the units, which brings in the skew between them. A unit without a
routed netlist or parasitics stops the run.

The wires between units are not laid out. Every net driven by a unit output
is taken as an unbuffered wire of 150 um (``TOP_STA_WIRE_UM``) from the driver
to each unit input or chip output that it reaches, with the signal wire
resistance and capacitance of the platform (32.3 ohm and 0.173 fF per um).
Each branch adds 26.0 fF to the load of the driver and an Elmore delay of
63.0 ps to its loads. The length is an assumption of the order of a unit's
side, because the units have not been placed together. Hold is checked with
no wire between units, as for two abutting units. The run reports the worst
setup and hold slack and TNS at both corners, the worst path of each and, for
every pair of units joined by a path across a unit edge, the worst such path
(the chip ports count as one unit). It leaves out repeaters, slew
degradation and coupling on the wires between units, and a reset tree for
the chip.

The chip clock tree above the units is modelled as balanced to the port
clock of every unit, the flop from which the unit's port delays are taken.
The run finds that flop in each unit by the rule of the constraint file and
checks it against the one named in the constraints that the layout wrote.
It takes the clock arrival at each such flop from the unit's own tree, at WC
(latest) and at BC (earliest), and gives every unit its own clock net from a
buffer on the chip clock whose delay is the latest arrival of all units less
the unit's own, with its output slew held at zero. It then checks that every
reference flop gets the clock at the same time. Two units laid out apart then
meet on the hold contract exactly as each assumed it. A real chip tree is
balanced at one corner, and the difference between corners is left to the
clock uncertainty. A unit taken from its synthesized netlist has no tree, so
all of its flops get the clock at the latest arrival. The extracted wire between a port and
the first cell behind it is not used on a net that crosses a unit edge, where
the assumed wire replaces it.

7.3 RAM tiling
--------------

Each RAM wrapper chooses its tiling when it is elaborated with macros. The
outline areas of the platform macros are read from their LEF files once and
kept as a constant table in the wrapper. A search over the depth in steps of
32 words picks banks, each built from one macro kind and sliced over the
width, so that the total outline area is least. A tie goes to fewer macros.
Banks are placed deepest first, so every bank base is a multiple of its depth
and a bank is selected by the upper address bits. The bank select is
registered with the read, so the output multiplexer follows the macro output
within the read cycle, and the wrapper holds the last read word because a
macro does not. An array of at most 4,096 bits stays in flops only when its
estimated flop area (0.5 um2 a bit) is below the tiling, which holds for
arrays of a few hundred bits. The 64x25 and 64x28 macros are left out, because
their edge pins sit at half the pitch of the others.

The tilings of the default build are listed below with their outline areas
and those of the earlier fixed tiling, which used 256x64 macros up to 256
words and 2048x39 macros above.

================  ==============================  ==========  ============
RAM               Tiling                          Area um2    Before um2
================  ==============================  ==========  ============
640 x 128         2 x 256x128, 2 x 128x64         3,531       13,548
640 x 64          2 x 256x64, 1 x 128x64          1,766       6,774
320 x 128         1 x 256x128, 6 x 64x22          1,800       13,548
320 x 64          1 x 256x64, 3 x 64x22           900         6,774
320 x 24          1 x 256x32, 2 x 64x20           470         3,387
160 x 40          4 x 64x20, 1 x 32x46            306         702
128 x 128         2 x 128x64                      722         1,404
32 x 144, 1R1W    4 x register file 32x46         409         843
================  ==============================  ==========  ============

7.4 Results
-----------

The figures below were measured on the current RTL with the make target
named in each row. Registering the unit ports on both sides added 12,073
cells to the default build (426,567 before) and raised its setup slack from
+364.9 ps.

==========================================  ==============================  ===========
Figure                                      Result                          Make target
==========================================  ==============================  ===========
Cells, default build                        439,416                         make synth
RAM macros, default build                   171, 79,728 um2 outline         make synth
Setup slack, default build, slow corner     +435.3 ps, no endpoint under    make synth
                                            208 ps
One-level 16x16 job on the gate netlist     DONE after 480 cycles, flow     make gate
                                            matches the model, control
                                            outputs known after reset
==========================================  ==============================  ===========

The unit layouts of the current RTL and constraint file are listed below,
with slack in ps as read by ``syn/report.py`` and the peak memory of
detailed routing. Each was laid out from the checkout of one commit, ab26b07
for the router and the rest of the iteration unit, 1e48a0b for the register
unit, c56c4a1 for the sequencer and 42b659c for the DMA and warp units,
whose unit RTL files and constraint file are the same as today's. The
gradient unit and the iteration stage were placed and routed to global
routing from aeaa1a1 and routed from 7ceffed, the pyramid unit placed from
e2f2ad4 and routed from 290862c; these differ from today's files only in
blocks of the flow configuration that the earlier units do not read. The
flow configuration has blocks that only the DMA, warp, gradient and
iteration stage units read (clock sink clusters and a 10 ps margin) and
that only the pyramid, sequencer, gradient and iteration stage units read (a hold
repair after detailed routing, below). The layouts ran with one to
six router threads, beside CI runs and other layouts.

==========  ======  ======  ===============  ===============  =======  ======
Unit        Cells   Macros  WC setup / hold  BC setup / hold  Route    Result
==========  ======  ======  ===============  ===============  =======  ======
pyr         9,864   20      +1061.5 / +7.6   +1269.0 / +0.0   6.0 GB   pass
route       2,107   0       +1052.5 / +15.9  +1240.5 / +3.8   2.6 GB   pass
iter_rest   2,666   0       +976.2 / +17.0   +1233.0 / +3.9   1.8 GB   pass
regs        13,774  0       +691.9 / +17.6   +768.4 / +2.2    4.8 GB   pass
grad        20,905  6       +558.8 / +28.1   +1172.3 / +4.7   7.8 GB   pass
seq         22,533  0       +491.3 / +16.0   +993.5 / +5.0    8.3 GB   pass
iter_stage  28,969  10      +466.3 / +31.6   +1194.4 / +5.1   10.6 GB  pass
dma         53,818  23      +488.2 / +29.8   +656.2 / +3.3    20.6 GB  pass
warp        48,532  56      +404.7 / +27.5   +1018.7 / +2.0   18.7 GB  pass
==========  ======  ======  ===============  ===============  =======  ======

Every net of the nine is routed with no DRC violation, and both supply
nets reach every cell. The pyramid unit's BC hold slack is +0.02 ps, a pass
with no margin to spare. The register unit (2,155 um2 of cells) routed with one
thread in a flow of 3.2 h, the gradient unit with two threads in 3.8 h and
the sequencer (3,110 um2) with five threads in 0.48 h, of which detailed
routing with the hold repair below took 21.5 min.

The gradient unit and the iteration stage missed hold at BC into a line
RAM macro in their earlier layouts: the gradient unit by 3.5 ps on a
separate macro clock tree and by 1.66 ps on one tree for macro and register
clock pins (design review, CL-6 and CL-14), the iteration stage by 2.69 ps
with a 5 ps hold margin and by 0.73 ps with a 15 ps margin, when the
extraction after detailed routing took 15.7 ps from its worst path.

Both were then laid out with the clock sink clusters and the 10 ps hold
margin of the DMA and warp units (below). The gradient unit missed by
2.50 ps, from ``beat_in_sample[25]`` to write data input 57 of its 128x64
sample row macro, whose clock arrived 5.5 ps after the feeding flop's. The
iteration stage missed by 1.76 ps, from ``in_flow_q[15]`` through three hold
buffers to write data input 15 of a 128x64 row RAM macro, whose clock
arrived 14.0 ps after the flop's. The repairs had inserted 2,991 and 77 hold
buffers (gradient unit) and 3,936 and 76 (iteration stage) after CTS and
global routing and met the 10 ps margin on the estimates, from which the
extraction took 12.5 ps and at least 11.8 ps. The cause is therefore the
estimate of the nets into macro pins, which no fixed margin bounds (design
review, CL-18).

The second layout of each repairs hold once more after detailed routing, on
the extracted parasitics (``syn/post_route_hold.tcl``, run by the flow's
hook after detailed routing, in a block of the flow configuration that only
the pyramid unit, the sequencer, the gradient unit and the iteration stage
read). The
script extracts the routed design, repairs every path under a 5 ps hold
margin at either corner with hold buffers, legalizes them, routes the
touched nets with incremental global routing and a second pass of the
detailed router in the same session, and extracts again. Both layouts were
routed from the placement, clock tree and global routing of the first. In
the gradient unit the script found 6 endpoints under the margin, inserted 6
buffers and left +4.67 ps, and the step of detailed routing took 37.5 min
with three threads (16 min of it in the script) and peaked at 7.84 GB. In
the iteration stage it inserted 5 buffers and left +5.06 ps, and the step
took 58.4 min (26 min in the script) and peaked at 10.55 GB. Both pass the
sign-off timing of ``syn/pnr_sta.tcl`` on the final extraction, with no
DRC violation after either pass of the detailed router.

The pyramid unit changed in its level heights (design review, CL-17), so
it was laid out again. With the flow configuration of its earlier layout it
missed hold at BC by 4.57 ps (TNS -16.52 ps) into its line RAM macros, and
it was then given the same repair after detailed routing, routed from the
same placement. The script found 173 endpoints under the 5 ps margin,
inserted 41 buffers and left +0.02 ps, and the step of detailed routing took
25.1 min with four threads (12 min in the script) and peaked at 6.0 GB.

The sequencer changed in the load of its pass configuration (design review,
CL-19), so it was laid out again. With the flow configuration of its earlier
layout it missed hold at BC by 0.31 ps between two of its own flops
(``u_geom/level_height_o[28]`` to ``wr1_cmd.cmd[71]``, the capturing flop's
clock 10.5 ps later than the launching one's), after the extraction of
detailed routing; setup and WC hold were met. It was then given the same
repair after detailed routing, in a second layout from the start. The script
found 32 endpoints under the 5 ps margin, inserted 32 buffers and left
+5.04 ps, and the step of detailed routing took 21.5 min with five threads
(7.6 min in the script) and peaked at 8.3 GB.

The DMA unit passes on its second layout. Its first (12,911 um2 of cells)
missed hold at BC by 13.76 ps (TNS -100.86 ps); its detailed routing ran
with five threads in 1.47 h and peaked at 19.8 GB. The worst path ran from
the flop ``r_data[39]`` to write data input 39 of a 128x64 register-file
macro of the read beat buffer of channel 0. The macro's clock pin hung from
a sixth-level clock buffer through a wire of 63.6 ps at BC, so it got the
clock 33.7 ps after the feeding flop. The repairs after CTS (7,999 hold
buffers) and after global routing (159 more) reached their 5 ps margin by
the estimates, from which the extraction after detailed routing took
18.8 ps. This is the skew of the gradient unit's miss, a long wire to a
macro clock pin that the estimate before detailed routing does not see.

Before the second layout, CTS was run with three settings on one placement
of the unit and the clock wires to the macros were read from the
placement estimates (BC, after the repair of CTS):

=======================  ============  =====================  ============
Sink clusters            Farthest      Flop to macro clock,   Hold buffers
                         macro pin     worst hold path        (5 ps margin)
=======================  ============  =====================  ============
CTS defaults             48.2 um       +125.6 ps              7,999
at most 10 within 20 um  13.1 um       +82.5 ps               9,122
at most 5 within 10 um   7.8 um        +100.9 ps              9,375
=======================  ============  =====================  ============

With the defaults one macro's clock pin was 48 um from its tree buffer, at
the end of a wire of 120.8 ps by the estimate. Clusters of at most 10 sinks
within 20 um gave every macro a leaf buffer within 13.1 um and the least
skew; the smallest clusters left one hold violation after the repair of
CTS. The second layout uses the 20 um clusters and a 10 ps hold margin, in
a block of the flow configuration that only the DMA and warp units read
(a 15 ps margin stopped the repair of CTS at the flow's buffer limit after
11,816 buffers, so it cannot be used). The repairs inserted 10,937 hold
buffers after CTS and 112 after global routing. Detailed routing ran with
six threads in 1.33 h and peaked at 20.6 GB; the unit has 13,350 um2 of
cells. Its worst BC hold path, +3.34 ps, runs from ``u_in.out_data_o[30]``
of write channel 2 into write data input 30 of a 128x64 element buffer
macro, whose clock arrives 33.1 ps after the flop's through a last wire of
28.7 ps. The repairs aimed at 10 ps by the estimates, so the extraction
took at least 6.7 ps from that path, against the 18.8 ps of the first
layout; the fix is part shorter clock wires and part wider margin. The placement was
made from the checkout of 2c9535e, whose files differ from 42b659c only in
that block; of its settings only the hold margin reaches a step before CTS,
the floorplan's setup-only repair, which does not use it.

The warp unit passes on its first layout of the current RTL, made with the
same block of the flow configuration as the DMA unit's second (clusters of
at most 10 sinks within 20 um, 10 ps hold margin). On its placement the CTS
defaults had left its macro clock pins up to 61.0 um from their tree
buffers and a macro 115.6 ps after its feeding flop at BC by the placement
estimates; with the block 49 of its 58 macro clock pins have a leaf buffer
within 16.2 um, the other nine hang from tree buffers up to 56.4 um away
(clock pins at macro corners that face a channel between macros or the die
edge, where no register lies near), and the worst such skew is 70.1 ps. The
repairs inserted 5,435 hold buffers after CTS and 161 after global routing.
Detailed routing ran with seven threads in 1.25 h and peaked at 18.7 GB;
the unit has 13,899 um2 of cells. Its worst BC hold path, +2.04 ps, runs
between two flops of the data unit's output path, not into a macro. The
flow's power grid check passes for both nets on the routed layout, so the
channel fault of the earlier RTL (design review, CL-7) does not return.

The unit layouts below were made on the RTL before every unit port was
registered and with the earlier minimum port delays of 50 ps at both ends
(section 7.2), so none of them stands for the current RTL. They are listed
below, with slack in ps at the slow (WC) and fast (BC) corners as
read by ``syn/report.py`` from the timing run of each finished layout, and the
peak memory of detailed routing. The units were run side by side on the
8-core build machine with one or two router threads each, while the
simulations of CI ran on the same machine.

==========  ======  ======  ===============  ===============  =======  ============================
Unit        Cells   Macros  WC setup / hold  BC setup / hold  Route    Result
==========  ======  ======  ===============  ===============  =======  ============================
route       2,116   0       +987.8 / +2.3    +1224.5 / +3.5   2.5 GB   pass
iter_rest   1,529   0       +386.2 / +21.2   +612.6 / +8.5    1.2 GB   pass
pyr         9,802   20      +990.4 (global)  -                4.7 GB   stopped in detailed routing
regs        13,549  0       +348.4 (global)  -                4.2 GB   stopped in detailed routing
seq         22,301  0       +490.3 (global)  -                5.1 GB   stopped in detailed routing
grad        20,905  6       +497.7 (global)  -                5.6 GB   stopped in detailed routing
iter_stage  28,211  10      +230.3 (global)  -                -        stopped in detailed routing
dma         47,708  23      +90.2 (CTS)      -                -        stopped in global routing
warp        46,401  56      -                -                -        not laid out on this RTL
==========  ======  ======  ===============  ===============  =======  ============================

The runs marked stopped were ended for lack of time, not by an error of the
flow, so they are not results of ``make pnr``. Their WC setup figures are
estimates after global routing (after CTS for the DMA unit). At that point the
gradient unit's estimate had one hold violation and the others none. The
memory column gives the most that detailed routing had used when it was
stopped, in its first or second iteration, with one thread (pyramid and
register units) or two. The DMA unit had 7,386 hold buffers from CTS. Its
detailed routing on the current RTL peaked at 19.8 and 20.6 GB (above), so it fits the
build machine alone and the unit is laid out whole. The split that was kept
in reserve, a read side (the read ports, fills, AR arbiter, R routing and
error slots, about 20,000 cells) and a write side (the write ports, AW
arbiter, W and B logic, about 27,500 cells), is not built. The warp unit was
not laid out again. This table replaces the layouts of the earlier RTL, made
with the separate macro clock tree, on which the gradient unit missed hold at
BC by 3.5 ps and the warp unit left two buffers without a ground connection
(design review, CL-6 and CL-7).

The DMA unit of the current RTL synthesizes to 53,818 cells with 10,318
flop bits and 23 register-file macros (flow synthesis of the 320/2/3
wrapper). Its cells are listed below by function, from a synthesis that
keeps every module (54,800 cells, because nothing is optimized across the
extra boundaries).

==============================================  ======  =========  ======
Function                                        Cells   Flop bits  Share
==============================================  ======  =========  ======
Beat and element prefetch of the buffers (8)    13,678  2,704      25.0 %
Burst walkers (5)                               10,530  1,640      19.2 %
Read and write channel logic (5)                7,474   953        13.6 %
Burst address FIFOs of the read channels (2)    3,334   608        6.1 %
RAM wrappers (9)                                3,254   928        5.9 %
Command registers (6)                           3,168   942        5.8 %
Skid buffers (6)                                2,945   742        5.4 %
Error slots                                     2,347   365        4.3 %
AXI channel registers and arbiters              2,189   414        4.0 %
W and B order FIFOs                             2,127   386        3.9 %
Buffer pointers and space                       1,878   236        3.4 %
Fill port                                       1,836   411        3.4 %
==============================================  ======  =========  ======

No array of the unit held in flops is larger than 512 bits. The four large
buffers and the fill port's burst queue are already register-file macros
behind the RAM wrapper. The largest flop arrays are the three-entry
prefetch of each write beat buffer (432 bits), which turns the registered
macro read into a head that gives one beat per clock, the three-entry
prefetch of each read beat buffer (384 bits), the error slot addresses
(320 bits, several written in one cycle) and the burst address FIFO of each
read channel (288 bits, read in the cycle of its R beat). The six command
registers (930 bits of command together, 942 flops with their valid and
ready flags) are separate registers that can all be
written in one cycle. Two savings were found and not made, because they
change RTL that is being laid out. By a reading of the code, the buffers
never use the hold register of the RAM wrapper (a synthesis without it has
2,844 fewer cells, and no equivalence check was run), and the fill port's
command register keeps 90 bits that are never read.

The clock tree now takes the macro clock pins into the register tree. With
the stock arguments CTS built a separate tree for the macro clock pins,
balanced at WC, whose long wires left the line RAMs of the gradient unit up
to 25 ps after the flops that feed them at BC. On one placement of the
gradient unit the change moved the worst BC hold slack at a macro input
before repair from -68.1 to -42.2 ps and needed 2,017 hold buffers instead of
2,098. The remaining hold need at the RAM inputs is not skew: the macros need
50 ps of hold, and with the 50 ps clock uncertainty that is more than a
flop's clock-to-Q and wire.

Rows now end 4 um to the left and right of every macro, so a channel between
two macros side by side holds no cells, while the channels above and below a
macro keep their rows for the clock buffers. The blockage that the macro
placer puts in a halo holds off global placement only, so repair and CTS
buffers could go into such a channel before. The warp unit was run through
CTS with these rows: no row piece is left that a ground strap does not cross,
and the power grid check passes for both nets after placement and after CTS.

The bound between units that was once taken from the port paths of each
layout (the slack of a unit's path to its port plus that of the next unit's
path from the port, less the overlap of their budgets) left out the wires
between units and the skew between their clock trees. It is replaced by the
assembled run below.

The assembled run was first made on the synthesized unit netlists
(``make top_sta TOP_STA_STAGE=synth``), with the iteration unit as its two
layout parts and 150 um wires between units. It was run before and after the
unit ports were registered on both sides and the APB response came from
flops (section 7.5). The figures are given in the table below, in ps.

======  =====  ================================  ================================
Corner  Check  Before: worst / between units     After: worst / between units
======  =====  ================================  ================================
WC      setup  -417.8 / -417.8                   +571.5 / +1,274.1
WC      hold   -17.4 / +43.3                     -17.4 / +44.7
BC      setup  +260.0 / +260.0                   +722.4 / +1,681.2
BC      hold   -52.0 / -30.7                     -52.0 / -3.0
======  =====  ================================  ================================

Before the change the worst setup path at WC ran from the sequencer's busy
flop through the register unit to ``pslverr_o``, and hold failed at BC into
the record RAM of an iteration stage from the stage before it. After the
change no path between two units has negative setup at either corner. The
worst setup path at WC is now a chip path from ``rst_ni`` to
``m_axi_rready_o``, and the least setup slack between two units is the
sequencer's pass start into the coarse input buffer of the warp unit. The
worst hold path at WC is ``rst_ni`` into the DMA unit, and the one at BC a
RAM input inside the DMA unit. Between units, hold at BC is short by at most
3.0 ps, on flop-to-flop paths that leave a unit from a flop and enter the
next into a flop with no wire between them. Synthesized netlists have no port
buffers, no buffer trees on nets of high fanout, no clock trees and no hold
repair, so the hold figures show only where the layouts must add delay, and
they are not a result for the layout. The hold contract of section 7.2 makes
each layout repair them, and the assembled run on the routed units is the
check that they compose.

A mixed run (``make top_sta TOP_STA_STAGE=mixed``) takes the routed netlist
and parasitics of every unit that has finished its layout and the
synthesized netlist of the rest. It was made with the router, the pyramid
unit and the rest of the iteration unit routed on the current RTL and
constraint file, listing every pair of units (``TOP_STA_PATHS=200``). Only
the paths between two routed units are a layout result. They are listed
below in ps, before and after the chip clock tree of section 7.2 was
modelled.

=================================  =====================  =====================  =====================
Pair of routed units               Hold WC / BC, before   Hold WC / BC, after    Setup WC / BC, after
=================================  =====================  =====================  =====================
router to pyramid unit             +30.6 / -16.2          +80.0 / +9.3           +1,528.6 / +1,785.5
pyramid unit to router             >= +79.3 / >= +13.0    not listed             +1,541.8 / +1,776.4
router to rest of iteration unit   >= +79.3 / >= +13.0    +118.4 / +29.2         +1,341.6 / +1,691.7
rest of iteration unit to router   >= +79.3 / +12.2       +93.7 / +18.5          +1,338.7 / +1,670.3
=================================  =====================  =====================  =====================

A pair is not listed when every endpoint that it reaches has a worse path
from another unit, because the run keeps one path per endpoint. The failing
path before the model ran from the credit return flop of the router
(``pyr_lvl2.credit_ret``) to the credit return flop of the pyramid unit. The
run then took the clock to the clock port of every unit at the same time,
while the layouts reach their port clock flops 123.1 ps (router) and
172.5 ps (pyramid unit) after their clock ports at WC, and 64.5 and 90.0 ps
at BC, so the pyramid unit's flops were 25.5 ps later at BC than the hold
contract assumes. With the chip tree balanced to these flops the pair meets
hold by 9.3 ps at BC. Paths into or out of a synthesized unit still miss
hold by up to 2.4 ps at BC, because those netlists have no hold repair, and
they are not a layout result.

A second mixed run was made with the sequencer, the DMA unit and the
iteration stage routed (the sequencer's layout of the table above, the DMA
unit's first layout and the stage's second) and the synthesized netlists of the rest, again listing every pair
(``TOP_STA_PATHS=200``). The chip clock tree model put the reference flops
of the three at 175.6, 253.5 and 211.0 ps at WC and 92.1, 135.0 and 112.0 ps
at BC, and lined them up. The one pair of routed units that share ports,
the sequencer and the DMA unit, is listed below in ps. The iteration stage
meets only the rest of the iteration unit, which was synthesized in this
run.

=================================  =====================  =====================
Pair of routed units               Hold WC / BC           Setup WC / BC
=================================  =====================  =====================
sequencer to DMA unit              +98.7 / +17.8          +1,148.4 / +1,583.6
DMA unit to sequencer              +105.2 / +19.9         +1,480.4 / +1,734.9
=================================  =====================  =====================

Paths into or out of a synthesized unit miss hold by up to 6.3 ps at BC in
this run (the synthesized router into the DMA unit), which, as above, is not
a layout result.

A third mixed run was made with the passing layouts of the DMA unit (its
second) and the warp unit routed and the synthesized netlists of the rest
(``TOP_STA_PATHS=200``). The model put the reference flops of the two at
253.4 and 301.1 ps at WC and 134.8 and 165.3 ps at BC, and lined them up.
The two share the fill port and are listed below in ps.

=================================  =====================  =====================
Pair of routed units               Hold WC / BC           Setup WC / BC
=================================  =====================  =====================
DMA unit to warp unit              +112.4 / +25.4         +1,276.4 / +1,637.2
warp unit to DMA unit              +124.6 / +28.4         +1,408.0 / +1,714.5
=================================  =====================  =====================

Paths into or out of a synthesized unit miss hold by up to 2.35 ps at BC in
this run (the synthesized register unit into the sequencer), again not a
layout result. No run has had every unit routed, because the routed
netlists of the earlier layouts were not kept.

7.5 Unit ports
--------------

A path between two units crosses two port budgets of 600 ps, so every unit
port is meant to be registered on both sides. An input must reach no RAM
macro pin and no multiplier, and must pass at most four gate levels before
its first flop, buffers and inverters not counted. An output must leave from
a flop, directly or through buffers.

``syn/port_audit.sh`` measures this on the netlist that the synthesis target
of the flow writes for one unit wrapper of the reduced build. OpenSTA reads it
with the slow-corner libraries and the macro libraries of the flow
configuration. For every input port it gives the worst delay to a flop or
macro pin, the most gate levels on the worst path to any one endpoint, and
the macro pins and output ports that the port reaches. For every output port
it lists the cells between the port and the flops that drive it. The inputs
whose cone reaches a multiplier are found by Yosys on the elaborated RTL,
because cell mapping leaves no multiplier boundary in the netlist. No input of
the units below reaches a multiplier.

The audit of the RTL before the port registers were added found the ports
below. Each input is given with its most gate levels and the delay of its
worst path at the slow corner, without wires.

==========  ===========================================  =======================================
Unit        Inputs past the rule                         Outputs not from a flop
==========  ===========================================  =======================================
grad        ``pass_cfg_i`` (24 levels, 989 ps),          ``i1_ready_o``, ``warp_ready_o``,
            ``i1_valid_i`` and ``warp_valid_i`` (7,      ``flow_credit_take_o`` and
            386 ps), ``flow_credit_ok_i`` and            ``rec_credit_take_o``, each from the
            ``rec_credit_ok_i`` (6, 351 ps),             valid and credit inputs, and
            ``pass_start_i`` and ``pass_flush_i`` (6,    ``rec_valid_o``
            329 ps)
seq         ``job_desc_i`` (17, 854 ps, and a wire to    ``job_take_o`` (from ``job_avail_i``),
            the tag of ``job_cpl_o``), ``job_avail_i``,  ``job_fail_o`` (from
            ``job_abort_req_i`` and ``dma_err_valid_i``  ``dma_err_valid_i`` and
            (9, 500 ps), ``dma_idle_i`` (5, 202 ps)      ``job_abort_req_i``), ``job_busy_o``,
                                                         ``job_cpl_valid_o``, ``pass_flush_o``,
                                                         ``dma_stop_o``
pyr         ``pass_cfg_i`` (10, 401 ps),                 ``src_ready_o`` (from ``pass_cfg_i``)
            ``src_valid_i`` (7, 255 ps), ``src_data_i``
            (5, 197 ps), ``pass_start_i`` and
            ``lvl1_credit_ret_i`` (5, 274 ps)
regs        APB inputs (6, 495 ps), ``job_busy_i`` (6,   ``job_avail_o`` (from ``job_busy_i``),
            403 ps), ``job_take_i``, ``job_fail_i`` and  ``job_abort_req_o`` (from the APB
            ``job_cpl_valid_i`` (5, 453 ps)              inputs, ``job_take_i`` and
                                                         ``job_busy_i``), ``prdata_o``,
                                                         ``pready_o``, ``pslverr_o``
route       ``pass_cfg_i``, ``wr1_credit_ret_i``,        every output, each a gate or
            ``grad_flow_take_i`` and                     multiplexer of its inputs (stream
            ``iter_flow_take_i`` (5, 227 ps)             valids and data, readies, credit
                                                         returns, credit grants)
iter stage  ``pass_cfg_i`` (22, 889 ps, 128 macro        none
            pins), ``in_valid_i`` (8, 332 ps, 10 macro
            pins), ``in_beat_i`` (2, 55 ps, 192 macro
            data pins)
iter        ``pass_cfg_i`` (22, 949 ps, 468 macro        ``flow_in_ready_o``,
            pins), ``in_valid_i`` (12, 483 ps, 10 macro  ``rec_in_ready_o`` and
            pins), ``in_beat_i`` (4, 201 ps, 192 macro   ``flow_credit_take_o``, each from
            pins), ``flow_in_valid_i`` and               ``flow_in_valid_i``,
            ``rec_in_valid_i`` (8, 486 ps),              ``rec_in_valid_i`` and
            ``flow_credit_ok_i`` (7, 398 ps),            ``flow_credit_ok_i``
            ``pass_start_i`` and ``pass_flush_i`` (5,
            259 ps)
warp        ``fill_req_ready_i`` and                     ``out_valid_o`` and ``out_sample_o``
            ``fill_rsp_valid_i`` (7, 308 ps),            (output FIFO), ``coarse_ready_o``,
            ``pass_start_i`` and ``pass_flush_i`` (6,    ``fill_rsp_ready_o``
            458 ps), ``fill_rsp_last_i`` and
            ``out_ready_i`` (5, 231 ps)
dma         ``ctl_stop_i`` (16, 953 ps, 18 macro pins    every command ready, ``ctl_idle_o``,
            and 11 outputs), the commands (12,           the read stream valids, the write
            651 ps) and their valids (7, 386 ps),        stream readies, the fill port readies
            ``wr0_data_i`` to ``wr2_data_i`` (straight   and valids, and the AXI valids and
            to 128 macro data pins each), the write      readies
            stream valids (7, 367 ps, 2 macro pins),
            ``rd1_ready_i`` (7, 328 ps),
            ``rd0_ready_i`` (6, 295 ps), and on the
            chip side
            ``m_axi_awready_i`` and ``m_axi_arready_i``
            (12, 697 ps), ``m_axi_wready_i`` (8) and
            ``m_axi_bvalid_i`` (7)
==========  ===========================================  =======================================

The warp unit was audited with its coarse flow inputs already registered.

The port registers below were then added at the cause. Pass control enters
each changed unit through a register (``sgof_pass_reg``), so the unit runs
one cycle behind the sequencer. Element streams enter through a two-entry
skid buffer whose ready and valid are both flops (``sgof_skid``), which keeps
one transfer per clock. The router passes each read channel through one such
buffer with a valid flop per consumer (``sgof_stream_fan``) and registers the
write streams, readies, credit returns and takes. The head of a level pass
registers its credit grant and its take, and the router registers the take
again and drives the grant from a flop. Up to ``CreditSpare`` (4) takes are
therefore in flight, and the router grants a credit only while it holds at
least that many. The sequencer keeps a copy of the shadow descriptor and
drives its state decodes from flops loaded with the next state, so those
outputs keep their cycle.

The job handshake and the APB response were registered afterwards. The
register unit decides the start of a job one cycle ahead, from the next state
of its queue, its completion FIFO and its hold and from its own record of the
active job, so ``job_start_o`` leaves a flop and no sequencer state enters the
decision. It takes the failure report and the completion record into flops
and drives the abort from a flop. The sequencer takes the start into a flop
and goes straight to the descriptor check, so a job runs the same cycles after
its start as before. It sends its record a cycle after its complete state,
so that a failure in the cycle that enters that state can still hold the
record back without a path from the failure inputs, and the register unit
takes the record a cycle later. Every job therefore takes two cycles more.
The abort and the DMA error report enter
the sequencer through at most four gate levels and raise stop one cycle later,
because the stop path from a failing R beat takes four of the five cycles of
the quiet window of the interface datasheet (two to the error report of the
DMA unit, one here and one in the DMA unit to act on stop, section 4), which
leaves one cycle to spare. They reach only stop, the failure report, the
command valids, the pass start and the load of the pass configuration in
that cycle, and the schedule turns to the drain a cycle later from registers, with the result and
the failing address. An abort reaches the sequencer two cycles after the
register unit accepts it, when the sequencer may already have completed the
job or met an error, so the register unit itself records ABORTED for an abort
that it accepted while the job was active and had not yet failed.

The APB response is formed in the first access cycle of every transfer and
leaves flops in the second. The outcome of a push is formed from the next
state of the queue, the hold and the start, and the failure and completion
reports of the sequencer enter that decision unregistered, within the input
rule, because they act in the second access cycle. ``pready_o`` leaves a
flop through one gate with ``rst_ni``, because the datasheet keeps PREADY low
from the first reset cycle, which a flop with a synchronous reset cannot do.
The audit lists it as logic from ``rst_ni``.

The state of every unit port after these changes is listed below. A port is
registered on both sides when a flop drives it in the sender and the
receiver takes it into a flop within the input rule above. A port that is
registered on its own side only is listed with the unit on the other side.

==========  ========================================  ==========================================
Unit        Registered on both sides                  Not registered on both sides, and why
==========  ========================================  ==========================================
grad        every port toward another unit: pass      ``rec_ready_i`` and ``rec_credit_ret_i``
            control, I1 and warped sample streams,    drive nothing.
            credit grants and takes, record stream,
            output beats
seq         every port: pass control, the job port    none
            (``job_start_i``, ``job_desc_i``,
            ``job_abort_req_i``, ``job_fail_o``,
            ``job_cpl_valid_o``, ``job_cpl_o``),
            the DMA commands, stop, idle and error
            report
pyr         every port: pass control, frame stream,   ``lvl1_ready_i`` to ``lvl3_ready_i``
            credit returns, write streams             drive nothing.
regs        the job port, the APB inputs,             ``pready_o``, a flop gated with
            ``prdata_o``, ``pslverr_o``, ``irq_o``    ``rst_ni`` so that PREADY is low in every
                                                      reset cycle. The reset is a chip input,
                                                      so the path is one gate.
route       every port: pass control, the streams,    none
            readies, credit grants, takes and
            returns of every unit
iter stage  every port: pass control, iteration       none
            number, input and output beats
iter        every port: pass control, flow and        none
            record streams, credit grant and take,
            flow output stream, the beats from the
            gradient unit and the stage chain
warp        every port: pass control, coarse flow     none
            stream, warped sample stream, fill port
dma         every port toward another unit:           The AXI ports, which are chip ports with
            ``ctl_stop_i``, the commands, their       the budget of the chip interface.
            readies and done pulses, ``ctl_idle_o``,
            the error report, the read and write
            streams with their readies and credit
            returns, the fill port
==========  ========================================  ==========================================

After the changes every unit passes the audit on every port toward another
unit, and the register unit on every chip port but ``pready_o``. The router passed on every port but the two readies from the
iteration unit, which reached its read buffers through five gate levels. The
read buffers now take the select of those two readies from a flop loaded with
the next pass kind, and the router passes on every port, the two readies with
four and three gate levels. The deepest warp input is ``pass_start_i``, with
four gate levels and 160 ps to the ready flop of the coarse input buffer.

The iteration unit registers its ports as follows. Each stage takes its
pass control through ``sgof_pass_reg`` and its input beat, valid and
iteration number through flops on entry. The rest of the unit takes its pass
control through ``sgof_pass_reg``, the flow and record streams through
``sgof_stream_skid`` with flop valid and flop ready, and the credit grant
into a flop, and drives its credit take from a flop, as the gradient unit
does, so the router's reserve of ``CreditSpare`` credits covers both. It
registers every stage input, including the head beat and the beats of the
gradient unit, and decodes the last active stage into one flop a stage for
the output select. The audit of the two layout parts after these changes
(``syn/port_audit.sh`` on the netlists of the synthesis target of the flow)
is listed below, with the most gate levels of each input before its first flop
and the delay of the worst path at the slow corner. No input reaches a RAM
macro pin or a multiplier, and every output leaves from a flop.

==========  =======================================================  ======  ========
Part        Input                                                    Levels  Delay ps
==========  =======================================================  ======  ========
iter_stage  ``pass_start_i``, ``pass_flush_i``, ``pass_cfg_i``       1       23.3
iter_stage  ``iteration_i``                                          1       22.7
iter_stage  ``in_valid_i``                                           1       159.3
iter_stage  ``in_beat_i``                                            2       56.7
iter_rest   ``pass_start_i``                                         4       131.4
iter_rest   ``pass_flush_i``                                         3       116.5
iter_rest   ``pass_cfg_i``                                           4       138.3
iter_rest   ``in_valid_i``                                           4       232.9
iter_rest   ``in_beat_i``                                            4       101.1
iter_rest   ``flow_in_valid_i``, ``rec_in_valid_i``                  3       178.0
iter_rest   ``flow_in_data_i``, ``rec_in_data_i``                    3       87.0
iter_rest   ``flow_credit_ok_i``                                     1       22.7
iter_rest   ``stage_out_valid_i``                                    3       217.9
iter_rest   ``stage_out_beat_i``                                     3       188.8
==========  =======================================================  ======  ========

The stream ends (``eol``, ``eof``), ``flow_out_ready_i`` and
``flow_out_credit_ret_i`` of the rest drive nothing. With only the beats
registered, synthesis put ``iteration_i`` of a stage five gate levels before
the dither register, so the stage registers it as well. ``pass_start_i``,
``pass_cfg_i``, ``in_valid_i`` and ``in_beat_i`` of the rest are at the limit
of four levels, through the open flag of the stream buffers and the source
select of the first chain register.

The DMA ports were registered after that audit, as section 4 describes, and
the DMA unit was audited again. It passes on every port toward another unit.
Its inputs from other units reach no macro pin and pass at most four gate
levels before their first flop (``rd0_ready_i``, 244 ps at the slow
corner), ``ctl_stop_i`` passes one, and each of its outputs toward other
units leaves from a flop or is a constant (``fill_cmd_done_o``). On the chip
side ``m_axi_awready_i`` and ``m_axi_arready_i`` pass 12 and 11 gate levels,
``m_axi_wready_i`` 8 and ``m_axi_bvalid_i`` 6, and the AXI VALID and READY
outputs are gated with ``rst_ni``, because the interface requires them low
during reset.

With the registered job handshake the deepest inputs of the register unit
and the sequencer are listed below, each with its gate levels and the delay of its worst path at the slow
corner, without wires.

==========  ======================  ======  =======  ============================
Unit        Input                   Levels  Delay    Worst endpoint
==========  ======================  ======  =======  ============================
regs        ``psel_i``,             4       278 ps   PRDATA flops
            ``penable_i``
regs        ``pstrb_i``             4       254 ps   staging registers
regs        ``job_cpl_valid_i``     4       168 ps   PSLVERR flop
regs        ``job_fail_i``          3       108 ps   PSLVERR flop
seq         ``dma_err_valid_i``     4       163 ps   command valid flops
seq         ``job_abort_req_i``     3       131 ps   command valid flops
==========  ======================  ======  =======  ============================


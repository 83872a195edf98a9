.. =============================================================================
.. sgm_microarchitecture.rst : stereo engine units, schedule and RAMs
.. =============================================================================

===========================================
Sungrebe-OF Stereo Engine Microarchitecture
===========================================

1 Block diagram
===============

The stereo engine ``sgof_sgm_top`` contains seven units joined by
SystemVerilog interfaces. The register unit hands jobs to the sequencer, which
checks the descriptor, gives the DMA unit one 2-D command per stream and
starts the datapath. The datapath is a non-stalling pipeline of valid-tagged
slots from the census unit to the write channels.

::

    APB --> sgof_sgm_regs --job--> sgof_sgm_seq --cmd--> sgof_sgm_dma <--> AXI4
                                        | ctl                 |  ^
                                        v                     |  | even, odd words
    left, right bytes --> sgof_sgm_census --> sgof_sgm_cost --> sgof_sgm_agg
                                                                  |
                                                 sgof_sgm_select <-+

The units and the links between them are listed below.

================  ====================================  ==========================
Unit              Contents                              Links
================  ====================================  ==========================
sgof_sgm_regs     APB4 registers, queue, shadow,        job (to the sequencer)
                  completion FIFO, interrupts, abort
sgof_sgm_seq      validation, DMA commands, job end,    job, ctl, four DMA
                  error and abort drain                 commands, DMA control
sgof_sgm_dma      two 2-D read channels, two 2-D        left and right byte
                  write channels, AXI4 manager          streams, even and odd
                                                        word streams
sgof_sgm_census   line buffers, census of both rows     census slots, credit
                  of a pair, slot schedule (the head)   returns of both writes
sgof_sgm_cost     right-descriptor windows, 16          cost slots
                  Hamming distances per clock
sgof_sgm_agg      four path aggregators, path RAMs,     sum slots
                  skew buffers, the sum S
sgof_sgm_select   minima, subpixel divider, right       even and odd words
                  disparity, left-right check
================  ====================================  ==========================

2 Slot schedule
===============

2.1 Slots and steps
-------------------

A slot is one group of 16 disparities of one pixel, so a pixel takes
``G = NDISP / 16`` slots, one per clock, group 0 first. Rows are taken in
pairs, row A (even y) and row B (odd y). A step is one pixel of row A and one
pixel of row B, and takes exactly 2G consecutive clocks: the G slots of the A
pixel, then the G slots of the B pixel. The census unit emits whole steps, and
may leave idle clocks between two steps while it waits for input rows or for
write credit.

The A slots of consecutive steps run through the even rows in raster order
(row 0, then row 2, and so on), and the B slots run through the odd rows in
the same way, K = 8 pixels behind. Step s carries A pixel number s and B pixel
number s - K of these sequences, where pixel number i of a sequence is pixel
``i mod W`` of its ``(i div W)``-th row. A half whose pixel number is below
zero or past the end of its sequence is empty: its G clocks pass with valid
low. The steps run from s = 0 to the last step that holds a valid half, so a
frame takes ``max(ceil(H/2) W, floor(H/2) W + K)`` steps. Because B runs K
pixels behind A across row ends, the B half of the first K steps of a row pair
carries the end of the B row of the pair before it. A frame with an odd height
ends with an A row that has no B row.

Each slot carries the tag ``sgm_slot_t`` of the package: the row (A or B), x,
the group, flags for the first and last group of the pixel, ``top_row`` for
y = 0 and ``last_col`` for x = W-1.

2.2 Timing through the pipeline
-------------------------------

Every datapath unit has a fixed latency from its input slot to its output
slot and keeps the spacing of the slots, so the layout of a step (G A slots,
then G B slots, in consecutive clocks) holds at every unit boundary. A unit
never waits, and nothing in the pipeline has a ready signal.

The pixel-pair period is 2G clocks at every NDISP: 4 at NDISP 32, 6 at 48,
up to 16 at 128. The left path of a row needs M_left of the pixel before in
the same row. Between the last slot of pixel x-1 and the first slot of pixel x
of one row lie the G slots of the other row, so the recurrence from the last
group of x-1 through its group minimum to the first group of x closes within
G + 1 clocks, three at NDISP 32.

2.3 Admission and credit
------------------------

The census unit admits a step only when every input row that the step's
census windows need is in its line buffers, for both frames, and when each
write channel holds a credit for every word already in flight. It counts
credits in words, starting from 256 (``WrCredits``) per channel at the start
of a job. A valid A half takes one credit of the even channel and a valid B
half one of the odd channel, and each ``credit_ret`` pulse of a channel gives
one back. Every admitted pixel leaves the select unit as exactly one word, so
the write channels never refuse a word.

3 Rows A and B in the aggregator
================================

Row A takes the three upper paths of the B row above it from the path RAMs,
and row B takes them from the skew buffer, which row A writes. Row B writes
the path RAMs. The top-left path of pixel x reads the neighbour's terms at
x-1, the top path at x and the top-right path at x+1, so each of the three
path RAMs is read at one address per A pixel and written at one address per B
pixel. A path RAM word holds the 16 terms of one group, and the minimum
M_r of each pixel is kept beside the words.

The clocks at which A's reads and B's writes fall within the 2G-clock period
depend on G, so no fixed depth keeps them apart at every NDISP. B's words
therefore wait in a staging buffer of up to 2G-1 words per RAM and are
written in clocks in which the RAM is not read. The same rule holds for the
skew buffers, which A writes and B reads. Every single-port wrapper is
checked by an assertion that no read and write fall in one clock.

Row A at pixel x reads addresses x-1 to x+1, and row B writes address x-K,
behind them. The skew K = 8 covers the top-right term of B, which needs A's
pixel x+1 complete with its minimum, the pipeline depth and the read ahead.
A new row pair starts while B finishes the pair before, and the skew buffer
holds enough pixels that the new A never overwrites an entry that the old B
still reads.

4 Select unit
=============

The right disparity of right pixel x' is final once the left pixels x' to
x'+NDISP-1 have passed, or at the end of the row. The select unit therefore
delays each row's left results by up to NDISP pixels before the left-right
check, and writes the words that are still held at the end of a row at one
word per clock while the next row of the same kind begins. Each row's words
leave in raster order, even rows on the even channel and odd rows on the odd
channel.

5 Units
=======

5.1 Census unit
---------------

Each frame has a ring of ten row slots, one single-port RAM per slot with 16
pixels per 128-bit word (80 words at MAX_WIDTH 1280), so the two frames use
20 RAMs and 204,800 bits. Pair p reads rows 2p-3 to 2p+4, clamped at the
frame edges, while rows 2p+5 and 2p+6 are written. A RAM is read only at the
start of a pair and at the end of each 16-column block, and the writer writes
one word per 16 bytes, so the enables are low while the unit waits. The 8x7
window of both frames forms the census of row A and row B at the same column.
Row B's descriptors then wait K = 8 steps in a line of flops, which carries
them across the start of the next pair. A column FIFO of four entries lies
between the column pipeline and the head. The head admits a step under the
rule of section 2.3 and emits its first slot two clocks later.

5.2 Cost unit
-------------

The right descriptors of the last MAX_DISP pixels of each row are kept in a
shift register of flops per row (12,288 bits at MAX_DISP 128). The popcount
of 48 bits is split into 6-bit chunks, two sums of four chunks and a final
add, each in its own stage, and the unit has a fixed latency of 5 clocks.

5.3 Aggregator
--------------

The aggregator has a fixed latency of 8 clocks. The left path of each row
keeps the previous pixel's 16 terms of every group and its minimum in flops.
To close the recurrence in G + 1 clocks at NDISP 32, the rule of the
algorithm document is formed as ``L = min(V - M, C + P2)`` with
``V = min(C + L(d), C + P1 + L(d-1), C + P1 + L(d+1))``, so the pixel
minimum comes from a minimum tree over V and does not wait for L.

The three path RAMs hold MAX_WIDTH x MAX_DISP/16 words of 136 bits each (the
16 terms of a group, and the pixel minimum beside the word of group 0). Each
is built of parts of up to 2,048 words, and each part of four 34-bit slices,
so that every part has its own registered enable, address and data and
drives few macro pins. Reads are requested one clock early, from the slot at
the aggregator input, so that the read data still arrives at its fixed stage.
The three skew buffers hold 16 pixels of 8 groups each and are addressed by
the pixel number since the start of the job, modulo 16, so that a new A row
never reaches an entry that the old B row still reads. Each of the six
single-port RAMs has a staging FIFO of 2G-1 = 15 words. At most 7 words were
seen in one at NDISP 128 in the unit's tests.

5.4 Select unit
---------------

The select unit forms the left minimum in two stages of a 16-lane tree,
merges it across groups while keeping the sums at d*-1, d* and d*+1 (the
sum at d*+1 comes from lane 0 of the next group when d* is in lane 15), and
divides in seven stages: the two rises, then den and ``|num|``, then five
shift-subtract steps for q. The right minima of each row kind are kept in one
RAM word per group, updated as the groups pass. The word of left pixel x
leaves 9 clocks after the last slot of pixel x+NDISP-1 of the same row. At a
row end the words of pixels W-NDISP to W-1 leave on consecutive clocks from 9
clocks after the last slot of pixel W-1, while the next row of the same kind
begins. The unit holds 11,264 bits at MAX_DISP 128.

5.5 DMA unit
------------

The DMA unit composes the flow engine's command registers, 2-D read and
write channels, arbiters and error slots. The two read channels share eight
outstanding read bursts and the two write channels eight write bursts. Each
read channel buffers 128 beats, and each write channel 256 elements and 32
beats. An error response is reported to the sequencer two cycles after it
arrives.

5.6 Register unit and sequencer
-------------------------------

The sequencer checks the descriptor in a five-stage pipeline, which forms the
buffer ends from 16x12-bit slice products. The cycle timing of a job, with S
the start cycle, is listed below.

=============================  ==============================================
Event                          Cycle
=============================  ==============================================
INVALID record                 S+6
DMA commands                   from S+6
Datapath start                 the cycle after the last command is taken,
                               S+7 at the earliest
DONE record                    3 cycles after the last command's done
Error or abort in cycle E      stop from E+1, flush after idle is seen,
                               record at E+5 at the earliest
=============================  ==============================================

The datapath configuration is loaded only with the datapath start. A failure
in the cycle in which the last command is taken cancels that start, and the
configuration keeps its value.

6 Synthesis
===========

The default build and the 320/64 build were synthesized by the stereo step
of ``make synth`` and timed at the slow corner from the synthesized netlist,
without placement or wires. The figures are listed below.

============  =======  ======  ==============  ===================  ========
Build         Cells    Macros  Macro outline   Worst slack / TNS    Under
                                               (slow corner)        208 ps
============  =======  ======  ==============  ===================  ========
1280 / 128    364,978  732     199,130 um2     +664.5 ps / 0        0
320 / 64      255,454  170     32,105 um2      +655.3 ps / 0        0
============  =======  ======  ==============  ===================  ========

Of the default build's cells, the aggregator holds 153,480 and 528 macros,
the cost unit 77,770, the census unit 39,245 and 180 macros, the DMA unit
41,113 and 16 macros, the select unit 31,089 and 8 macros, the sequencer
11,671 and the register unit 9,850. Before the path RAMs were built of
registered parts, their address and data fanned out to 340 macro pins per
RAM, and the default build missed the clock by 9,322 ps. The 640/64 and
1920/128 builds were not synthesized, and no stereo build has been placed or
routed.

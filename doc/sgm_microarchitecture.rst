.. =============================================================================
.. sgm_microarchitecture.rst : stereo engine units, schedule and RAMs
.. =============================================================================

==========================================
Sungrebe-OF Stereo Engine Microarchitecture
==========================================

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

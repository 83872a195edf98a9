.. =============================================================================
.. sgm_verification.rst : stereo engine verification plan
.. =============================================================================

===========================================
Sungrebe-OF Stereo Engine Verification Plan
===========================================

1 Reference model
=================

1.1 Bit-exact model
-------------------

``dv/model/sgm/sgm_model.py`` computes a whole stereo job from the two frames
and the job parameters, written from the Stereo Engine Algorithm document
alone. It uses NumPy arrays indexed [y, x] for per-pixel values and [y, x, d]
for per-disparity values. Each path loops only along its recurrence (over x
for the left path, over y for the three upper paths) and works on whole
columns or rows at once. The array types are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Value
     - Type
     - Range and check
   * - census descriptor
     - uint64
     - bit k as in the algorithm, bits 48 to 63 zero
   * - cost C
     - uint8
     - 0 to 48, 48 where ``x - d < 0``
   * - path term L
     - uint8
     - formed in int16, the model stops with an error above ``48 + P2``
   * - sum S
     - uint16
     - 0 to 700
   * - d*, offset, dR
     - int32
     - the model stops with an error where an interior minimum gives
       ``den < 1`` or ``|num| > den``
   * - output word
     - uint16
     - ``16 d* + off``, or 0xFFFF

The operands ``L + P1`` and ``M + P2`` are saturated at 255 as the algorithm
writes them, although the saturation changes no result. The public functions
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Function
     - Algorithm section
     - Result
   * - ``census(frame)``
     - 1
     - descriptors of one frame, edge samples clamped
   * - ``cost_volume(left, right, ndisp)``
     - 2
     - C for every pixel and disparity
   * - ``aggregate_path(cost, path, p1, p2)``
     - 3
     - L of one path (``left``, ``top_left``, ``top``, ``top_right``)
   * - ``aggregate(cost, p1, p2)``
     - 3
     - S, and the four paths when asked
   * - ``left_disparity(sums)``
     - 4.1
     - d* and the subpixel offset
   * - ``right_disparity(sums)``
     - 4.2
     - dR of every right pixel
   * - ``output_words(...)``
     - 4.3
     - output words and the invalid mask
   * - ``run_job(left, right, ndisp, p1, p2, lr_en, lr_max)``
     - all
     - every value above in one dictionary

A 1280x800 job at NDISP 128 takes about 5.5 s of model time on one core, as
printed by ``make test`` (test ``sgm_quality_1280``, column ``model s``).

1.2 Case folder
---------------

``dv/model/sgm/gen_case.py --out DIR <job> [--next <job> ...]`` writes one
case of one or more jobs, which the testbenches load with
``+case_dir=DIR``. A test line asks for a case with ``sgmgen=``, whose
arguments are split at commas. The job options are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Option
     - Default
     - Meaning
   * - ``--scene NAME``
     - plane
     - scene or corner-case input of section 2
   * - ``--width W``, ``--height H``
     - 64, 16
     - frame size
   * - ``--ndisp N``
     - 32
     - NDISP
   * - ``--p1 P1``, ``--p2 P2``
     - 10, 120
     - path penalties
   * - ``--lr-max M``, ``--no-lr``
     - 1, on
     - LR_MAX, and LR_EN cleared
   * - ``--seed-name NAME``
     - the scene's own
     - seed name of section 2.4
   * - ``--stride-pad BYTES``
     - 0
     - added to every stride, a multiple of 16
   * - ``--tag T``
     - 0x5300 + job index
     - software tag
   * - ``--dumps``
     - off
     - also write the cost and sum dumps
   * - ``--max-width``, ``--max-disp``
     - 1280, 128
     - build limits used to refuse a job

A job whose descriptor breaks a constraint of the Stereo Engine Interface
Datasheet, section 3, is refused and no case is written. The files of a case
are listed below. Every hex file holds one value a line in lower-case hex
with a fixed digit count, and the per-pixel files are in raster order.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``jobs.txt``
     - one job folder name a line in push order (``job0``, ``job1``, ...)
   * - ``<job>/desc.txt``
     - ``key value`` lines with width, height, ndisp, p1, p2, lr_en,
       lr_max, left_base, left_stride, right_base, right_stride, out_base,
       out_stride and tag, in that order (addresses, strides and tag in 0x
       hex, the rest decimal)
   * - ``<job>/left.hex``, ``right.hex``
     - W H frame bytes, two digits
   * - ``<job>/expected.hex``
     - W H output words, four digits
   * - ``<job>/costs.hex``
     - with ``--dumps``, C for y, then x, then d from 0 to NDISP-1, two
       digits
   * - ``<job>/sums.hex``
     - with ``--dumps``, S in the same order, three digits
   * - ``<job>/truth.hex``
     - for the scenes of section 2.2, ``floor(16 d + 0.5)`` of the ground
       truth, four digits
   * - ``<job>/occluded.hex``
     - for the same scenes, 1 for an occluded pixel and 0 otherwise, one
       digit

Strides are the width and twice the width rounded up to 16 bytes, plus the
stride pad. The buffers are placed in the order left, right, map for each job
in turn. The first starts at 0x1000_0000 plus a skew, and each next one at the
next 16 MiB boundary past the end of the one before plus a skew. The skews
cycle through 0xF40, 0xE80, 0xFC0, 0xD00, 0xF80, 0xC40, 0xEC0, 0xF00 and
0x010, so that rows start at many offsets within a 4 KB page. No two
buffers of a case overlap.

The dumps are in raster order, not in the slot order of the datapath. At
1280x800 and NDISP 128 each dump has 131 million lines, so the dumps are meant
for small frames.

1.3 Model self-checks
---------------------

``dv/model/sgm/test_sgm_model.py`` prints ``sgm model: N passed, M failed``
and exits non-zero on a failure. Most of its checks compare against a scalar
Python implementation of the algorithm in the same file, which loops over
pixels, paths and disparities and shares no code with the model. Both were
written from the same reading of the algorithm document, so a misreading
common to both is not caught. The hand-worked values guard against that for
the cases they cover. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Check
     - Reference
     - Pass condition
   * - Census bit order
     - hand-computed: raster ramp gives bits 0 to 23 and its inverse bits 24
       to 47, one darker sample at (+2, +1) gives bit 32 and at (-1, -1) bit
       16
     - equal
   * - Census edge clamp
     - hand-computed: a darker sample at (1, 0) seen from (0, 0) gives bits
       4, 11, 18 and 24
     - equal
   * - Cost outside the frame
     - 48 for every ``d > x``
     - equal, no cost above 48
   * - Left path at P1 = P2 = 127
     - hand-computed on flat frames: L at d = 10 is 48, 96, 144, 175, 175
       for x = 0 to 4 with M = 0
     - equal
   * - One path step with saturated operands
     - hand-computed
     - equal
   * - ``max_cost`` input at P1 = P2 = 127
     - every path
     - largest L 175, more than 30 % of terms above 128
   * - Subpixel offset
     - hand-computed (den = 1, ``|num| = den``, q = 15, exact quarter) and
       exact fractions for ``a - b`` from 1 to 39 and ``c - b`` from 0 to
       39, rounded half away from zero
     - equal, offset zero at d* = 0 and NDISP-1
   * - Ties
     - smallest d for d* and dR
     - equal
   * - Right disparity at the row end
     - sums that would win if ``x' + d > W-1`` were allowed
     - ignored
   * - Validity, LR_MAX 0 and 3, check off
     - hand-computed
     - equal
   * - Whole job on noise (40x9, NDISP 32), ``max_cost`` (48x8, NDISP 48,
       P1 = P2 = 127, LR_MAX 3), ``box`` (37x11, LR_MAX 0), ``slant`` with
       W = NDISP = 32 (P1 = P2 = 1, check off), ``flat`` (33x8) and
       ``low_texture`` (35x13, LR_MAX 2)
     - scalar implementation
     - C, the four L, S and the words equal
   * - Textured plane at 96x24
     - ground truth
     - over 90 % valid, under 1 % more than 1 px off
   * - Right view by construction
     - integer-disparity copy of ``box`` without noise or gain
     - ``right[y, x - d] = left[y, x]`` at every counted pixel, occluded
       columns as computed by hand
   * - Scenes
     - two runs, another seed name, NDISP 32 to 128
     - equal, different, ground truth within 0 to NDISP-1
   * - Case folder
     - files read back and re-run, three jobs with dumps, padding, LR_MAX 3
       and the check off
     - equal, aligned, no buffer overlap, invalid jobs refused
   * - Quality measure
     - hand-computed figures, an all-invalid and a short words file
     - equal, miss reported, short or unparsable file refused

2 Scenes
========

2.1 Rendering
-------------

``dv/model/sgm/sgm_scenes.py`` makes every scene at any size and NDISP. A
scene is a list of planes. Plane k has the disparity
``d(x, y) = NDISP (base + slope_x x / (W-1) + slope_y y / (H-1)) + extra`` in
left-frame coordinates, a support (the whole frame, or a box given as
fractions of W and H) and a texture fixed to its surface. A later plane of the
list lies in front of an earlier one.

The texture of plane k is a grid of H rows and ``W + NDISP + 16`` columns
whose column ``x + 8`` holds left-frame position x. It is the sum of four
white-noise fields, drawn in turn from one generator and blurred by Gaussians
of sigma 1, 2, 4 and 8 px (truncated at 4 sigma, reflected at the grid
edge), each scaled to unit deviation and weighted 0.5, 1, 1 and 1. The sum
is scaled to a deviation of 40 grey levels and added to 128. A texture is
read along its row with the Keys cubic kernel (a = -0.5), which returns the
grid value at an integer position.

The left frame at (x, y) shows the front plane whose support holds (x, y). The
right frame at (x', y) shows, of the planes whose support holds the point
``x = (x' + alpha + gamma y) / (1 - beta)`` (with ``d = alpha + beta x +
gamma y``), the one with the largest disparity there. Left pixel x therefore
sees right pixel ``x - d``. The frames are then

::

    left  = round(T_left + 1.5 n_left)
    right = round(0.92 T_right + 9 + 1.5 n_right)

with n a standard normal field of each camera, rounding half up and clipping
to 0 to 255. The ground truth is the disparity of the front plane at each
left pixel. A left pixel is occluded when ``x - d < 0`` or when the right
frame at the continuous position ``x - d`` shows another plane.

2.2 Fixed scenes
----------------

The four scenes of the quality measure were fixed before any RTL result and
are listed below. The box spans x from 0.35 W to 0.7 W and y from 0.25 H to
0.75 H, and the low-texture patch spans x and y from 0.3 to 0.7 of the
frame, on the plane's surface.

.. list-table::
   :header-rows: 1
   :widths: 14 12 44 30

   * - Scene
     - Seed name
     - Planes (base, extra, slopes)
     - At 320x200, NDISP 64
   * - ``plane``
     - texture-a
     - 0.375, 0.3
     - d = 24.3
   * - ``slant``
     - texture-b
     - 0.08, 0.2, slope_x 0.6
     - d from 5.32 to 43.72 across the frame
   * - ``box``
     - texture-c
     - background 0.2, 0.4, box 0.55, 0.7
     - d = 13.2 and 35.9, 22.7 px occluded at the box's left edge
   * - ``low_texture``
     - texture-d
     - 0.3, 0.55, slope_y 0.1, patch contrast 0.1 (deviation 4 grey levels)
     - d from 19.75 to 26.15 down the frame

2.3 Corner-case inputs
----------------------

The inputs below have no ground truth. They serve the testbenches and the
self-checks.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Name
     - Seed name
     - Frames
   * - ``flat``
     - none
     - grey 128 in both frames
   * - ``noise``
     - noise-a
     - independent uniform noise, 0 to 255, in each frame
   * - ``max_cost``
     - noise-b
     - one strip of uniform noise ``W + NDISP/4`` wide, the left frame its
       first W columns and the right frame its last W, so that
       ``right[x - NDISP/4] = left[x]``. The true disparity costs 0 and the
       others grow towards ``48 + P2``, so at P1 = P2 = 127 most operands of
       the minimum pass 255.

2.4 Seeds
---------

A seed name is turned into a NumPy ``default_rng`` seed by taking the first
eight bytes of its SHA-256 digest as a little-endian integer. A scene draws
its texture of plane k from ``<seed name>:plane<k>`` and the camera noise
from ``<seed name>:noise-left`` and ``<seed name>:noise-right``. The noise
input uses ``noise-a:left`` and ``noise-a:right``, and ``max_cost`` uses
``noise-b:strip``. Test lists name seeds only in this form.

3 Quality measure
=================

3.1 Figures
-----------

``dv/model/sgm/sgm_quality.py`` measures the figures of the Stereo Engine
Algorithm document, section 5. A pixel counts when its ground truth is not
occluded, and the ground truth is taken in 1/16 px as written to
``truth.hex``. The figures and targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Figure
     - Definition
     - Target
   * - valid
     - share of the counted pixels with a valid word
     - at least 90 %
   * - bad
     - share of the valid counted pixels with ``|word - truth| > 16``
     - at most 5 %
   * - mae
     - mean of ``|word - truth| / 16`` over the valid counted pixels
     - at most 0.35 px

A figure that cannot be formed, for example with no valid pixel, counts as a
miss. Every job of the measure uses P1 10, P2 120 and the left-right check
with LR_MAX 1. The script prints one row per scene and size and exits
non-zero when any row misses a target. ``--set 320`` runs the four scenes at
320x200 with NDISP 64, and ``--set 1280`` at 1280x800 with NDISP 64 and 128.
With ``--words FILE --case DIR [--job NAME]`` it measures the words that the
engine wrote, one four-digit word a line in raster order, against the ground
truth of the case. A file of the wrong length or with an unparsable line is
refused.

3.2 Model figures
-----------------

The figures of the bit-exact model are listed below. They were measured by
``make test`` (tests ``sgm_quality_320`` and ``sgm_quality_1280``).

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 12 10 10 10 10

   * - Scene
     - Size
     - NDISP
     - Counted
     - valid %
     - bad %
     - mae px
     - Result
   * - plane
     - 320x200
     - 64
     - 59,000
     - 98.35
     - 0.02
     - 0.233
     - pass
   * - slant
     - 320x200
     - 64
     - 62,600
     - 99.92
     - 0.01
     - 0.135
     - pass
   * - box
     - 320x200
     - 64
     - 59,000
     - 97.98
     - 1.27
     - 0.412
     - miss (mae)
   * - low_texture
     - 320x200
     - 64
     - 59,311
     - 97.43
     - 1.58
     - 0.218
     - pass
   * - plane
     - 1280x800
     - 64
     - 1,004,000
     - 99.66
     - 0.00
     - 0.233
     - pass
   * - slant
     - 1280x800
     - 64
     - 1,019,200
     - 99.97
     - 0.00
     - 0.141
     - pass
   * - box
     - 1280x800
     - 64
     - 1,004,000
     - 99.59
     - 0.34
     - 0.213
     - pass
   * - low_texture
     - 1280x800
     - 64
     - 1,005,244
     - 98.64
     - 1.41
     - 0.213
     - pass
   * - plane
     - 1280x800
     - 128
     - 984,800
     - 99.61
     - 0.00
     - 0.233
     - pass
   * - slant
     - 1280x800
     - 128
     - 1,014,400
     - 99.86
     - 0.01
     - 0.128
     - pass
   * - box
     - 1280x800
     - 128
     - 985,200
     - 99.40
     - 0.32
     - 0.214
     - pass
   * - low_texture
     - 1280x800
     - 128
     - 987,316
     - 98.55
     - 1.47
     - 0.216
     - pass

3.3 Known miss
--------------

The ``box`` scene at 320x200 misses the mean-error target, so
``sgm_quality_320`` fails and is listed as a known issue. The three upper
paths carry the disparity of the rows above across a horizontal depth edge,
so the background reaches up to six rows into the top of the box and the box
reaches up to seven rows into the background below it. The census window
also widens the box by two columns at its right edge. These 736 pixels
(1.27 % of the valid counted pixels) are off by 21 px on average and carry
two thirds of the absolute error, and the other valid pixels have a mean
error of 0.14 px. The
same scene with the seed names texture-e, texture-f and texture-g gives 0.395,
0.448 and 0.395 px. At 1280x800 the box edges hold a smaller share of the
frame and the target is met. The scene and the target are kept as they are.

4 Top-level testbench
=====================

4.1 Structure
-------------

``sgof_sgm_tb`` in ``dv/sgm/tb`` drives ``sgof_sgm_top`` through the APB4
manager and the AXI4 memory model of the optical-flow testbench, used as they
are. It is written from the Sungrebe-OF Stereo Engine Interface Datasheet and
the top's ports only. Each Verilator build has one pair of MAX_WIDTH and
MAX_DISP, and the test is chosen with ``+test=``. A test loads every job of
its case into the memory model before reset, and the runner starts every
simulation from a random initial state. The testbench prints ``TB PASS`` only
after every check of the test has passed, and any failed check ends the run
with ``$fatal``.

The bound checker modules of the RTL run in every simulation, and a failed
assertion ends the run. A reset may last a single cycle, so every property
that looks back with ``$past``, ``$stable``, ``$rose`` or ``$fell`` is held
off until each cycle it reaches back to is out of reset.
``reset_one_cycle`` drives such resets in running jobs.

The testbench runs only descriptors that the build accepts. A case that breaks
a rule of the Stereo Engine Interface Datasheet, section 3, for the build
ends the run before reset, because such a job would end INVALID instead of
being compared. The tests of failures build their broken descriptors from a
valid job of the case.

A bus log beside the memory model records the cycle of every burst start (the
first cycle of an ARVALID or AWVALID), of every burst end (the last R beat, or
the B handshake) and of the first error response. It follows R by ID and B in
order, and gives each burst to the job whose buffer holds its address, which
works because no two buffers of a case overlap. Cycles are numbered as the
memory model counts them, and a CTRL write is placed in the cycle in which
PREADY is high.

4.2 Checks
----------

The checks made on every job that ends DONE are listed below. The memory model
makes the bus checks on every burst of every test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Registers after reset
     - ID, the CONFIG fields, STATUS, STICKY, IRQ_STATUS, IRQ_ENABLE and the
       completion registers read their reset values, every staging register
       reads zero, and all ones written to it read back as all ones (MATCH
       0x137F_7FFF, TAG 0x0000_FFFF). A write with two strobes low keeps
       those bytes, the unmapped offsets 0x01C, 0x064 and 0x800 raise PSLVERR
       and read zero, CTRL reads zero, and CPL_POP on an empty FIFO changes
       nothing
   * - Staging registers
     - read back before each push as written
   * - Completion record
     - STATUS shows one record and no job, the record has the job's tag,
       result DONE and CPL_ADDR zero, and the completion registers read zero
       after the pop
   * - Cycle count
     - CPL_CYCLES is at least the step clocks ``2G max(ceil(H/2) W,
       floor(H/2) W + 8)`` and at most the cycles from the push to the record
       seen by the testbench
   * - Interrupt
     - ``irq_o`` rises one or two cycles after the completion cycle, which is
       the push cycle plus CPL_CYCLES for a push to an idle engine, and
       IRQ_STATUS holds exactly the expected causes
   * - Map
     - every word equals ``expected.hex``, and the first ten mismatches are
       printed with x, y, the expected and the seen word before the count
   * - Row padding
     - bytes of a map row past 2W are still the poison byte 0xC3
   * - Traffic
     - exactly ``H ceil(W/16)`` read beats with ARID 0 and as many with
       ARID 1, and exactly ``H ceil(2W/16)`` write beats carrying ``2 W H``
       strobed bytes. Where jobs overlap in time, the bus log counts the
       beats of each job by address, and the write beats are taken from AWLEN
   * - Stray words
     - every word held by the memory model lies in a buffer of the case
   * - Idle bus
     - no burst is outstanding and no VALID is high after the record
   * - Bus rules
     - the memory model ends the run on a burst outside the legal rows of its
       stream (left frame for ARID 0, right frame for ARID 1, map rows for
       writes), a WSTRB that differs from the row data, a burst across 4 KB,
       more than eight reads or writes outstanding, RREADY low with reads
       outstanding, a VALID that drops or a payload that changes before READY,
       and a VALID or READY high in reset

Before each job the map words are set to the inverse of their expected value,
so a word that is never written cannot match. The testbench takes the DRAM
bytes of a job from the beat counters of the memory model, 16 bytes a beat.

4.3 Failure, abort and reset checks
-----------------------------------

The checks made on jobs that fail, on aborts and on resets are listed below.
The completion cycle is known exactly for a job pushed to an idle engine, as
the push cycle plus CPL_CYCLES, and every test places its failing or aborted
job so.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Quiet window
     - no burst starts from the sixth cycle after the failing response or the
       abort write up to the completion cycle. Where no job follows, the
       memory model holds the window open until the next job is pushed
   * - Drain
     - every burst of the failed job that started has ended by its completion
       cycle, and at least one other burst was outstanding at the failing
       response, so that the drain is exercised
   * - Failure record
     - BUS_ERROR with the address of the failing burst as the memory model
       gave it, ABORTED with CPL_ADDR zero, and no further record
   * - Queue after a failure
     - each later job starts no burst before the failed job's completion
       cycle and runs DONE with its own record, traffic and map
   * - Queue after an abort
     - STATUS shows no queued job right after the abort write, and no bus
       handshake follows in the 500 cycles after the record
   * - Reset
     - in every cycle with ``rst_ni`` low, PREADY, ARVALID, AWVALID, WVALID,
       BREADY and RREADY are low. An APB access with a phase in a reset cycle
       must end without a response. The first read after reset starts in the
       first cycle after reset, has PREADY high two cycles later with one
       wait state and returns the ID, and every register then reads its
       reset value with ``irq_o`` low
   * - After a reset
     - no VALID rises after reset until the next push (200 cycles in
       ``reset_traffic``), and the next job runs DONE and matches the model

4.4 Watchdog
------------

Unless a test line gives ``+max_cycles``, the run ends after ``100,000 + R
sum(2 S + (H + 8)(Lr + Lw + 64) + 20,000)`` cycles, where the sum is over
the jobs of the case, R is the number of job runs of the test, S the step
clocks of a job, and Lr and Lw the read and write latencies of the memory
model. Under random ready the sum is scaled by 100 over the lowest ready
percentage. A job that is open while the bus makes no handshake for 50,000
cycles ends the run earlier.

4.5 Plusargs
------------

The plusargs of the testbench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Plusarg
     - Effect
   * - ``+test=NAME``
     - test of section 5.1
   * - ``+case_dir=DIR``
     - case folder, given by the runner
   * - ``+rd_latency=N``, ``+wr_latency=N``
     - read and write latency of the memory model (100 and 20 by default)
   * - ``+ready_pct=P``, ``+seed_name=NAME``
     - random ready and RVALID, BVALID on every channel, and the seed name of
       the memory model
   * - ``+reorder``, ``+interleave``
     - read data of the two IDs returned out of order and interleaved
   * - ``+poll``
     - IRQ_ENABLE stays zero, the record is found by polling CPL_INFO, and
       ``irq_o`` must stay low
   * - ``+error_on=left|right|write``, ``+error_nth=N``
     - the nth read burst of a frame or the nth write burst of the map fails
       (``bus_error``, ``error_queued``). ``bus_error`` gives DECERR on reads
       and SLVERR on writes
   * - ``+error_resp=slverr|decerr``, ``+abort_in_drain``
     - the failing response of ``error_queued``, and an abort written six
       cycles after it
   * - ``+abort_after=N``
     - cycles from the push to the abort (``abort``, ``abort_push``)
   * - ``+abort_point=NAME``, ``+queued=N``, ``+second_abort``
     - abort point of ``abort_point`` (section 5.1), jobs queued behind the
       aborted one, and a second abort right after the first
   * - ``+reset_when=reads|writes``
     - traffic at the reset of ``reset_traffic``
   * - ``+reset_seed=NAME``
     - seed name of the reset points of ``reset_one_cycle``
   * - ``+left_edge=N``
     - the case must hold an invalid word in at least half of the words of
       columns 0 to N-1, or the run ends before reset
   * - ``+figure_cycles=NAME``, ``+target_cycles=N``
     - print ``figure: NAME <cycles> target N PASS|FAIL`` and fail the run when
       the target is missed
   * - ``+figure_bytes=NAME``, ``+target_bytes=X``
     - the same for DRAM bytes per pixel
   * - ``+max_cycles=N``
     - whole-run cycle limit

Every job also prints a line ``perf: <job> width W height H ndisp N cycles C
step_cycles S bytes_per_pixel B``.

5 Top-level tests
=================

5.1 Tests
---------

The tests are listed below. The runner builds 1280:128 (the default), 320:64,
640:64 and 1920:128 (MAX_WIDTH:MAX_DISP) for ``dv/sgm/tb/tests.txt``, and the
default build for ``dv/sgm/tb/tests_perf.txt``.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Test
     - Checks
   * - ``case_job``
     - each job of the case pushed to an idle engine and checked as in
       section 4.2
   * - ``back_to_back``
     - two to five jobs queued at once, each record in push order, the
       ``irq_o`` rises of jobs after the first exactly CPL_CYCLES apart, so
       every queued job starts in the cycle after the record before it
   * - ``invalid``
     - thirteen descriptors that each break one rule end INVALID with no bus
       handshake and CPL_CYCLES 7, then an invalid job queued between two
       copies of a valid job leaves the second to run DONE
   * - ``bus_error``
     - the job ends BUS_ERROR with the failing burst's address, no burst
       starts six or more cycles after the failing response, and the same job
       then runs DONE
   * - ``error_queued``
     - four jobs pushed at once, the first fails on its nth burst and the
       other three wait in the queue. The first ends BUS_ERROR under the
       checks of section 4.3, and the three run DONE in order, each matched
       word for word with exact traffic. With ``+abort_in_drain`` the abort
       leaves BUS_ERROR in the record and only the ERROR cause set, the three
       never start, and the second job of the case then runs alone
   * - ``abort``
     - an abort of the active job ends it ABORTED with CPL_ADDR zero, no burst
       starts six or more cycles after the abort write, and the same job then
       runs DONE
   * - ``abort_point``
     - an abort placed by a bus event: ``first_read`` at the first read of
       the left frame, ``mid_pair`` at the first write burst of the odd map
       row of the middle row pair, ``last_row`` at the first write burst of
       the last map row, and ``reads_done`` at the read of the last right
       frame row. The job ends ABORTED with the quiet window, the queue is
       empty and stays idle, a second abort during the drain changes nothing,
       and the last job of the case then runs DONE
   * - ``abort_edge``
     - a reference run gives the completion cycle of a job with a second job
       queued, and three replays place the abort write one cycle before, in
       and one cycle after it. Before, the job ends ABORTED and the second is
       dropped. In the completion cycle, the record keeps DONE with the
       reference's CPL_CYCLES, the map matches and the second job is dropped
       without a burst. After, the first ends DONE and the second, which
       started in that cycle, ends ABORTED
   * - ``abort_issue``
     - an abort written in each cycle from the third to the twelfth after the
       start of a job on an idle engine, across the field checks, the cycle
       in which the last channel command is taken and the first bursts. Each
       run ends ABORTED with its record at most seven cycles after the later
       of the abort write and the last R beat or B handshake, irq_o rises
       one or two cycles after the completion cycle, and no burst starts
       after the quiet window. Some runs but not all must make bursts. A
       second job then runs DONE and matches the model
   * - ``abort_idle``
     - an abort with nothing queued changes nothing. Two jobs queued behind a
       full completion FIFO are dropped by an abort with no record, no
       ABORT cause and no traffic after the pops. PUSH and ABORT in one write
       to an idle engine leave only the pushed job, which runs DONE after the
       pops
   * - ``abort_push``
     - PUSH and ABORT in one write end the active job ABORTED, drop the queued
       job and run the pushed one DONE. The quiet window runs up to the
       aborted job's completion cycle
   * - ``staging``
     - every staging register is written with a seeded pattern, in full and
       with two strobes low, while the first job runs, while the second waits
       in the queue and while the second runs. The second job's descriptor is
       written and pushed during the first job. Both end DONE with exact
       traffic and matching maps
   * - ``reset_traffic``
     - before the reset an INVALID record waits, IRQ_STATUS holds ERROR, the
       queue holds four jobs behind the active one and STICKY is set. The
       reset lands with two or more reads and no write issued, or with two or
       more write bursts outstanding, and the checks of section 4.3 follow
   * - ``reset_one_cycle``
     - ``rst_ni`` is low for one cycle at twelve points of the first job of
       the case, each after a new push, and the checks of section 4.3 follow
       every reset. A reference run after a one-cycle reset records what is
       outstanding in each cycle of the job, and later runs repeat its
       timing, because the memory model reseeds in reset. The points are
       drawn from ``+reset_seed``: one in the first eight cycles after the
       push, three each among the cycles with only reads, with reads and
       writes and with only writes outstanding, one while writes wait for B
       after the last AW handshake, and one from two cycles before to one
       cycle after the completion cycle. An access to STATUS or TAG has its
       setup, first or second access cycle in up to nine of the reset
       cycles, those six or more cycles after the push. The
       test fails unless the resets met only reads, only writes and both
       outstanding, and every job of the case then runs DONE
   * - ``queue_full``
     - a sixth push is refused with PSLVERR and STICKY bit 0, a job pushed
       while five records wait does not start until a pop, and all six jobs
       end DONE in order

The test lines are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Feature
     - Case or stimulus
     - Tests
   * - Fixed scenes at 320x200
     - plane, slant, box and low_texture, NDISP 64, build 320:64
     - ``sgm_*_320x200``
   * - Small frames of each scene
     - NDISP 32 to 96 on the default build, 32 and 48 on 320:64
     - ``sgm_plane_96x24``, ``sgm_slant_112x20``, ``sgm_box_128x24``,
       ``sgm_low_texture_160x16``, ``sgm_box_320_ndisp_32``,
       ``sgm_slant_320_ndisp_48``
   * - Every NDISP
     - noise, 32 to 128 in steps of 16, width NDISP + 24, height 9
     - ``sgm_ndisp_*``
   * - Path terms past 255
     - max_cost with P1 = P2 = 127
     - ``sgm_max_cost_p127``
   * - Frame sizes
     - odd height 17, height 8, width equal to NDISP at 32 and 128, width
       1001, width 1280 on the default build, and the smallest frame (32x8 at
       NDISP 32)
     - ``sgm_odd_height_17``, ``sgm_min_height_8``, ``sgm_width_ndisp_*``,
       ``sgm_width_1001``, ``sgm_width_1280``, ``sgm_min_frame_32x8``
   * - Frame edges
     - plane at NDISP 128 whose disparity near 48 exceeds x in the first
       columns (``+left_edge=48``), and widths 49 and 93, one and thirteen
       pixels past a 16-pixel group, for the right end of the top-right path
     - ``sgm_left_edge_ndisp_128``, ``sgm_right_edge_*``
   * - Left-right check and penalties
     - LR_EN off, LR_MAX 0 and 3, P1 = P2 = 40
     - ``sgm_lr_*``, ``sgm_p1_eq_p2``
   * - Flat frame, padded strides
     - flat at NDISP 32 and at 131x9 with NDISP 128, a stride pad of 48 bytes
     - ``sgm_flat``, ``sgm_flat_ndisp_128``, ``sgm_stride_pad``
   * - Builds 640:64 and 1920:128
     - a full-width job on each, then a full-width job followed by a small
       one (33x8 on 640:64, 200x9 at NDISP 128 on 1920:128) queued behind it
     - ``sgm_build_640``, ``sgm_build_1920``, ``sgm_build_*_back_to_back``
   * - Memory timing
     - ready 60 % with reordered and interleaved read data, ready 35 % in
       order, latencies 1 and 100
     - ``sgm_random_ready*``, ``sgm_latency_*``
   * - Polling
     - IRQ_ENABLE zero
     - ``sgm_poll``
   * - Job sequences
     - five queued jobs with different NDISP, size, P1, P2 and LR settings,
       three queued jobs on 320:64 from a full-width job down to 32x8, two
       queued jobs of one size, three jobs one at a time
     - ``sgm_back_to_back``, ``sgm_back_to_back_320``,
       ``sgm_back_to_back_same_size``, ``sgm_sequence``
   * - Failures and the queue
     - as in the table above
     - ``sgm_invalid``, ``sgm_bus_error_*``, ``sgm_abort``,
       ``sgm_abort_push``, ``sgm_queue_full``
   * - Bus errors with jobs queued
     - a 200x16 job at NDISP 64 ahead of 64x9, 100x9 and 48x8 jobs. SLVERR on
       the 9th left frame burst, DECERR on the 8th right frame burst, SLVERR
       on the 3rd and DECERR on the 6th map burst (write latency 200, so that
       other bursts are outstanding), and DECERR on the 9th left frame burst
       with an abort in the drain
     - ``sgm_error_*_queued``, ``sgm_error_abort_in_drain``
   * - Abort points
     - a 480x10 job at NDISP 32, aborted at each point, with a second abort
       at ``reads_done`` and ``last_row`` and three jobs queued behind
       ``mid_pair``, then a 96x9 job at NDISP 48
     - ``sgm_abort_first_read``, ``sgm_abort_mid_pair``,
       ``sgm_abort_reads_done``, ``sgm_abort_last_row``,
       ``sgm_abort_queued``
   * - Abort at the job end and while idle
     - 32x8 jobs at NDISP 32
     - ``sgm_abort_edge``, ``sgm_abort_idle``
   * - Abort around the end of command issue
     - a 96x10 job at NDISP 32, then a 64x9 job at NDISP 48
     - ``sgm_abort_issue``
   * - Staging writes and reset
     - a 200x16 job at NDISP 64, then 96x12 or 80x9, and a write latency of
       200 for the reset during writes
     - ``sgm_staging_during_job``, ``sgm_reset_during_*``
   * - One-cycle resets
     - a 96x40 job at NDISP 32 on 1280:128 and 320:64 and a 128x48 job at
       NDISP 32 on 1920:128, with read and write latencies of 5 to 10 cycles
       and ready 60 to 75 %, then a small job. The frames are tall because
       at 96x24 on 1280:128 the engine had read every row before its first
       write burst, so no cycle had reads and writes outstanding
     - ``sgm_reset_one_cycle``, ``sgm_reset_one_cycle_320``,
       ``sgm_reset_one_cycle_1920``

5.2 Target figures
------------------

``dv/sgm/tb/tests_perf.txt`` (``make perf``) runs the four fixed scenes at
1280x800 with NDISP 64 and 128 and a read latency of 100 cycles on the default
build. Each job is compared word for word, and the run fails when a figure
misses its target. The targets are at most 8.5 M cycles per frame pair at
NDISP 128, 4.3 M at NDISP 64, and at most 4.2 DRAM bytes per pixel.

The figures of the perf list are listed below. They were measured with the
lines of ``make perf`` for the stereo engine, run through the test runner at
``--opt=-O0``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 15 20 15

   * - Scene
     - NDISP
     - Cycles per frame pair
     - Target
     - DRAM bytes per pixel
     - Target
   * - plane
     - 64
     - 4,102,738
     - 4,300,000
     - 4.000
     - 4.200
   * - plane
     - 128
     - 8,198,866
     - 8,500,000
     - 4.000
     - 4.200
   * - slant
     - 64
     - 4,102,738
     - 4,300,000
     - 4.000
     - 4.200
   * - slant
     - 128
     - 8,198,866
     - 8,500,000
     - 4.000
     - 4.200
   * - box
     - 64
     - 4,102,738
     - 4,300,000
     - 4.000
     - 4.200
   * - box
     - 128
     - 8,198,866
     - 8,500,000
     - 4.000
     - 4.200
   * - low_texture
     - 64
     - 4,102,738
     - 4,300,000
     - 4.000
     - 4.200
   * - low_texture
     - 128
     - 8,198,866
     - 8,500,000
     - 4.000
     - 4.200

Every job of the list matched the model word for word. The steps alone take
4,096,064 clocks at NDISP 64 and 8,192,128 at NDISP 128, so the first rows and
the pipeline add 6,674 and 6,738 cycles. Each frame byte is read once and each
map word written once, which gives exactly 4 bytes per pixel at a width of
1280.

5.3 Known issues
----------------

No top-level test of the stereo engine fails on the current RTL except the
quality test ``sgm_quality_320``, which misses its mean-error figure on the
box scene at 320x200 (section 3) and is listed as a known issue.

5.4 Limits of the top-level tests
---------------------------------

The limits below were found by reasoning over the testbench and were not
closed.

* WINDOW_ERROR is not reached, because a valid descriptor gives every stream
  a window that holds all of its rows.
* ``back_to_back`` declares the buffers of every job of the case legal at
  once, so a job that reads another job's frames is caught only by the read
  beat total of the sequence.
* The cycle count is bounded from below by the step clocks and checked
  exactly only as the spacing of ``irq_o`` rises in ``back_to_back`` and as
  equal across the replays of ``abort_edge``. The time to read the first rows
  and the pipeline depth are not bounded except by the targets of section
  5.2.
* The quiet window ends at the completion cycle of the failed or aborted job.
  A job queued behind it is checked to start no burst up to that cycle, not
  to start in the cycle after it.
* The abort points are placed by bus events, so the step that the datapath
  has reached at the abort is not observed. At ``mid_pair`` the odd row's
  first write burst follows its first pixels by up to 16 beats of words and
  the delay of the select unit.
* ``abort_edge`` relies on replays that take exactly as many cycles as the
  reference, which each replay that keeps DONE checks. The replay with the
  abort one cycle early cannot check it.
* The read errors are placed so that they come after the four pushes. Other
  memory timing can move them, and the test then fails at its STATUS check
  instead of passing with fewer jobs queued.
* The requests that meet in one cycle and are not tested at the top level
  are a push in the cycle a job starts with the queue full, a W1C in the
  cycle a cause is set, an abort together with an error, and a pop together
  with a new record.
* A reset in the setup, first or second access cycle of an APB access is
  tested only for reads of STATUS and writes of TAG in ``reset_one_cycle``,
  and in the first access cycle of a read of STATUS in ``reset_traffic``.
* ``reset_one_cycle`` places its resets on the timeline of the reference
  run, which later runs are expected to repeat. It counts what was
  outstanding at each reset as it happened, so a run that leaves the
  reference timing can still pass when every kind of traffic was met.
* No planted faults were run against these tests, so their power to catch a
  wrong design rests on reasoning alone.

6 Formal proofs
===============

6.1 Build and harness
---------------------

The proofs run SymbiYosys on a formal-only build below the product range,
with MAX_WIDTH 32 and MAX_DISP 32. Every job of the proofs has a width of 32
and NDISP 32 (G = 2), and its height is 8 or 9, chosen freely at each start.
At MAX_DISP 32 the staging buffer of each path RAM and skew buffer holds
three words. The two harnesses, ``sgof_sgm_agg_formal_top`` and
``sgof_sgm_select_formal_top``, apply reset in the first cycle and drive the
unit from ``sgof_sgm_formal_head``, which produces the slot schedule of the
Stereo Engine Microarchitecture, section 2.1. Step s carries A pixel s and B
pixel s - K, each half as G slots in consecutive clocks, and an idle clock
may fall only between two steps. The inputs and their assumptions are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Assumption
   * - ``ctl.start``
     - only while the head is idle, never together with ``ctl.flush``, and
       only once the last slot is 8 clocks (aggregator) or 80 clocks (select
       unit, 2 NDISP + 16) old, as the sequencer starts a job only after its
       last word
   * - ``ctl.flush``
     - free, ends the job of the head
   * - idle clocks
     - free between steps
   * - costs, sums, P1, P2, LR_EN, LR_MAX
     - free
   * - watched reader
     - one per RAM, picked freely at each start among the reads the job
       makes (section 6.3)

6.2 Abstractions
----------------

The proofs run on a reduced model. The abstractions and what each leaves out
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Abstraction
     - Left out
   * - The read and write data of every RAM of the aggregator are free
       values (cut points), and so are the read data of the left result RAM,
       the right banks and the minima RAM of the select unit.
     - The path terms, minima, sums and output words. No property depends
       on a data value, so the cuts only add behaviours. The values are
       compared with the bit-exact model by the unit tests.
   * - The RAM access of a path RAM or skew buffer is taken at the request
       of ``sgof_sgm_agg_port`` and registered by the checker, as the port
       registers it.
     - The part registers, part select and RAM wrappers inside the port.
   * - One width (32), one NDISP (32) and MAX_DISP 32.
     - Other G, other widths and the deeper staging buffers of larger
       MAX_DISP. These run in simulation only (section 6.6).
   * - The select unit is fed by the head directly.
     - The aggregator and select chain as one model.

6.3 Properties
--------------

Each property is a checker with counters and one-expression immediate
assertions for Yosys, and a second checker with the same property as
concurrent SVA, bound in simulation. The checkers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Checker
     - Tool
     - Property
   * - ``sgof_sgm_agg_ram_prop``, one per path RAM and skew buffer
     - SymbiYosys
     - Row A reads from each path RAM exactly the words that the B row above
       wrote, and row B reads from each skew buffer exactly the words that
       the A row above wrote.
   * - ``sgof_sgm_select_order_prop``, one per write stream
     - SymbiYosys
     - Every pixel of every row leaves its write stream exactly once, in
       raster order.
   * - ``sgof_sgm_agg_ram_sva``, bound to ``sgof_sgm_agg_upper``
     - Verilator
     - the RAM property, on every read of every path
   * - ``sgof_sgm_select_order_sva``, bound to ``sgof_sgm_select``
     - Verilator
     - the order property, on every word of both streams

The RAM checker follows one watched reader slot per job (a pixel and a
group). Its writer is the slot of the row above at x - 1, x or x + 1, as the
path takes it, and the same group. For a reader at pixel number n of its
row kind and a path offset o, the writer is B pixel number n + o - W in the
path RAM and A pixel number n + o in the skew buffer. The checker keeps a
queue of the slots whose words are staged, fed by the slots of its own copy
of the pipeline, and tags each RAM write with the head of that queue. It
asserts the rules below.

* A RAM read happens exactly when the slot at StageIn is of the reading row
  and its neighbour q is inside the frame, and not for the top row.
* A word is staged exactly when a non-first group of the writing row
  reaches StageWord or its last group reaches the last stage (group 0 with
  the pixel minimum), never both in one clock, and never into a full
  staging buffer. Every RAM write has a staged word.
* The watched read finds the writer's word at the address where it was
  written, and no other word was written there in between.

The simulation checker tags every word with the job, row pair, x and group
of its slot and compares every read with the tag that the row above must
have left. It fails unless it has checked path RAM reads past the second row
pair and skew buffer reads past the first.

The order checker counts, per row kind, the pixels that enter the unit, the
left results stored, the words read out and the words written. It asserts
that the left result of pixel j is stored 11 clocks after the pixel's last
slot enters, in entry j mod MAX_DISP with sequence number j, that word j
reads entry j only after that store and before pixel j + MAX_DISP replaces
it, that each word leaves 4 clocks after its read, that no stream has more
words than pixels, and that every word is out 80 clocks after the job's last
slot. Word j therefore carries pixel j of its row kind, which is x = j mod W
of row 2 (j div W) + kind. The simulation checker asserts the same with the
job end taken at the next start, and the testbench in addition compares each
word with a value that names its pixel (section 6.6).

6.4 Induction
-------------

All three proofs are k-induction (``smtbmc yices``, ``mode prove``), at
depth 12 for the aggregator and 20 for the select unit. The properties alone
are not inductive, because the watched words and counters persist across a
row. The helper assertions below close the induction. They are proven in the
same tasks as the properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Helper assertions
   * - ``sgof_sgm_formal_head``
     - The head is idle at step 0 or at the last step, never inside a step
       while idle, and its step and phase are in range.
   * - ``sgof_sgm_agg_formal_top``
     - The valid bits, slot tags and skew pixel numbers of the aggregator
       pipeline match the slots the head sent, the A and B pixel counters
       match the pixels sent, the staging FIFO pointers agree with its
       count, and every latched watched reader is a read the job makes.
   * - ``sgof_sgm_agg_ram_prop``
     - Each pipeline slot has the slot number that its stage implies and was
       sent no more clocks ago than its stage allows. The checker queue holds as many words as the staging FIFO
       plus a write under way, in staging order, each of a legal group,
       already staged, staged at most 9 clocks ago (three words, each
       written within G + 1 clocks) and with the address of the RAM layout
       (x G_max + g in the path RAM, (pixel mod 2K) G_max + g in the skew
       buffer). The writer's word has landed exactly when it has been
       staged and has left the queue, and the address it landed at is that
       of the layout. A word over the writer's word can only follow the
       watched read.
   * - ``sgof_sgm_select_order_prop``
     - The unit's own pixel, store and emit counters equal the checker's.
       The pixels and words in flight account for the difference of the
       counts. The final right pixel counter equals its value from the
       Stereo Engine Microarchitecture, section 4 (the whole row after its
       last pixel, x - NDISP + 1 after pixel x). Words left to go after the
       job are at most the clocks left to the 80-clock bound, and the words
       that are final but not yet out leave room for the stores that follow
       (``final - emitted + (2G - 1) (stored - final) <= MAX_DISP`` while
       stores lead).

The cover tasks show that the assumptions leave the checked events
reachable. They run without idle clocks or flushes, which keeps the deep
traces cheap. ``sgm_read_cover`` reaches a watched read and a later write
over the watched word for all six RAMs, and a row-pair transition.
``sgm_job_cover`` reaches the end of a job of height 8 and of height 9
without the RAM checkers, whose assumptions it does not change.
``sgm_select_cover`` reaches the last word of the first even row and of the
first odd row, and a row-pair transition.

6.5 Results
-----------

The tasks are listed below with the results and run times of single runs of
``sby -f <file> <task>`` on the shared 8-core machine, one or two tasks at a
time. ``make formal`` runs every task but ``sgm_read_cover`` and
``sgm_select_cover``, which take 20 to 40 minutes each and run only in
``make formal_long``, outside CI.

.. list-table::
   :header-rows: 1
   :widths: 18 22 28 12 20

   * - Task
     - File
     - Mode
     - Result
     - Run time
   * - ``sgm_line_prove``
     - ``sgof_sgm_agg.sby``
     - k-induction, depth 12
     - PASS
     - 646 s
   * - ``sgm_skew_prove``
     - ``sgof_sgm_agg.sby``
     - k-induction, depth 12
     - PASS
     - 237 s
   * - ``sgm_read_cover``
     - ``sgof_sgm_agg.sby``
     - cover, depth 180
     - PASS
     - 1164 s
   * - ``sgm_job_cover``
     - ``sgof_sgm_agg.sby``
     - cover, depth 650
     - PASS
     - 911 s
   * - ``sgm_order_prove``
     - ``sgof_sgm_select.sby``
     - k-induction, depth 20
     - PASS
     - 24 s
   * - ``sgm_select_cover``
     - ``sgof_sgm_select.sby``
     - cover, depth 230
     - PASS
     - 2316 s

6.6 Simulation of the properties
--------------------------------

``dv/sgm/formal/tests.txt`` runs ``sgof_sgm_formal_tb``, which drives the
aggregator and the select unit from one slot schedule with random idle
clocks between steps, with the two SVA checkers and the unit checkers bound.
The aggregator gets random costs. The select unit gets sums whose minimum
lies at ``min(x, (3x + 5y) mod NDISP)`` and rises by 20 per disparity, with
the left-right check off, so that every word is 16 times that disparity.
The value moves by 3 from one pixel to the next and by 10 from one row of a
kind to the next, so a word out of place shows a wrong value except where
the values repeat. The testbench compares every word with that value in
stream order and counts the words of each job. The tests cover the proof
build and the MAX_WIDTH 320 builds at MAX_DISP 64 and 128, NDISP 32 to 128,
widths 32 to 320, heights 8 to 11, up to three jobs back to back and a job
cut short by a flush. The helper assertions of section 6.4 are not run in
simulation.

6.7 Planted faults
------------------

The faults below are deliberate test bugs. ``run_faults.py`` applies each to
a copy of ``rtl/`` outside the repository and runs the named proof task on
the copy, either as a bounded check from reset on jobs without idle clocks,
which gives a trace, or with the task's own induction. A fault counts as
caught only when the run ends FAIL (bounded) or FAIL or UNKNOWN (induction)
and names a failed assertion. The faults and the first failing assertions
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 34 20 30

   * - Fault
     - Change (deliberate test bug)
     - Run
     - First failing assertion
   * - ``skew_read_side``
     - skew buffer read at pixel number minus the offset, so the diagonal
       paths swap neighbours
     - ``sgm_skew_prove``, bounded to depth 48, FAIL (103 s)
     - the watched read of ``sgof_sgm_agg_ram_prop`` at step 38
   * - ``skew_first_word``
     - row A's group-0 word staged at the pixel number of StageWord
       instead of the last stage
     - ``sgm_skew_prove``, bounded to depth 96, FAIL (166 s)
     - the staged address helper of ``sgof_sgm_agg_ram_prop`` at step 45
   * - ``line_read_offset``
     - path RAM read at x instead of x plus the path offset
     - ``sgm_line_prove`` by induction, UNKNOWN (16 s)
     - the watched read of ``sgof_sgm_agg_ram_prop``, in the induction step
   * - ``line_first_word``
     - row B's group-0 word staged at the x of StageWord instead of the
       last stage
     - ``sgm_line_prove``, bounded to depth 72, FAIL (83 s)
     - the staged address helper of ``sgof_sgm_agg_ram_prop`` at step 47
   * - ``emit_read_next``
     - a word reads the left result entry after its own
     - ``sgm_order_prove`` by induction, UNKNOWN (3 s)
     - the read entry assertion of ``sgof_sgm_select_order_prop``, in the
       induction step

The run times are those printed by ``run_faults.py``. The path RAM read
fault first shows at the reads of the second row pair, about 130 clocks into
a job. A bounded check of ``line_read_offset`` to depth 150 had reached step
90 after 670 s and was stopped, so the fault is run by induction, which
gives no trace from reset. The two staging faults are caught by a helper
assertion before any read of a wrong word.

The five faulty copies were also simulated once, each with
``sgof_sgm_formal_tb`` built by hand from the copy at MAX_WIDTH 320 and
MAX_DISP 64, for one 97x9 job at NDISP 32 without idle clocks. Each run
stopped at a failed SVA assertion: ``a_skew_read_writer`` for the two skew
buffer faults, ``a_line_read_writer`` for the two path RAM faults and
``a_emit_entry`` for the select fault. These runs are not part of any script.

One more fault was run once and is not in the script because it was not
caught. With the stored-count term removed from the emit condition of
``sgof_sgm_select_row`` (a word leaves once its right pixel is final), a
bounded check of ``sgm_order_prove`` reached depth 144 without a failure in
12.5 min and was stopped. At this geometry the term never decides, because
the last left result of a row is stored 6 clocks after the row becomes final,
while the 31 words before it take at least 31 clocks to leave. It was not
run at other geometries.

6.8 Known weaknesses
--------------------

* The proofs cover one job geometry (W = NDISP = 32, G = 2) on a build below
  the product range. At W = NDISP the final right pixels only move at row
  ends, so the mid-row case of the select unit (pixel x - NDISP + 1 final
  after pixel x) never occurs in the proofs. Larger G, wider jobs and deeper
  staging buffers run in simulation only.
* The RAM property is checked at the port request. A fault in the part
  select, the part registers or the RAM wrappers of ``sgof_sgm_agg_port``
  is outside the proof, and the simulation checker takes the same request
  signals.
* The proofs check addresses, enables and order, not data. A word that
  reaches the right address with wrong contents is found only by the unit
  tests against the model.
* The order proof ends at the output register of each stream. The path of
  the left result from its RAM read to the output word is checked only by
  the simulation testbench.
* The covers run without idle clocks or flushes.
* No cover of the select harness reaches the end of a job, so the
  completion assertion (every word out 80 clocks after the last slot) is
  not shown to apply in a reachable state by that harness. A cover of that
  state needs a depth of about 630 and was stopped at step 260 after 8 min.
  The same head reaches the end of a job in ``sgm_job_cover``.
* The cover tasks are too slow for the CI budget (``sgm_select_cover``
  2316 s, ``sgm_read_cover`` 1164 s and ``sgm_job_cover`` 911 s), and
  ``sgm_line_prove`` at 646 s is more than a few minutes.

7 Mutants
=========

The stereo engine's 30 one-line faults are deliberate test bugs, each
applied only to a copy of the RTL. They were drawn with the project's
drawing script from the random source ``sungrebe-sgm-mutants`` into their own
table, 15 in control logic (DMA unit 7, register unit 4, sequencer 4) and 15
in the datapath (aggregator 7, census unit 5, select unit 3, cost unit none),
and the table was committed before any run. ``make mutants`` runs each row
against the tests of its unit, its own test first: the control unit tests
for the register unit and the sequencer, the unit tests of the DMA unit, the
aggregator and the select unit, and the top-level list for the census and
cost units.

In the first run 24 rows were killed and 6 survived. Five survivors are
equivalent and are proved so by eqy (S03 and S17, an extra loop turn that
writes past the end of an array; S16, a minimum that picks the other of two
equal operands; S22 and S24, a function result widened by zero bits that
every caller drops). The sixth, S27, narrows the census unit's height
register to 11 bits, which only matters when rows arrive later than a pair
needs them in a frame of more than 2,047 rows. ``sgm_max_height_4095_slow``,
a 32x4095 job at a read latency of 600 cycles with random ready, was added
for it and kills it (the census checker's ``a_left_write_free_slot`` fires).
The test column of each row names the test that killed it in that run. No
row is waived.

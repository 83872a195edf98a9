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

.. =============================================================================
.. verification.rst : verification plan, models, scenes and tests
.. =============================================================================

===============================
Sungrebe-OF Verification Plan
===============================

1 Strategy
==========

Every job result of Sungrebe-OF is defined on integers by the Sungrebe-OF
Algorithm document, so the engine is checked word for word against an integer
model written from the specification alone. A second model runs the same
algorithm in float64 and measures how far the integer arithmetic moves the
flow. Units whose arithmetic or flow control is hard to reach from the top
have their own testbenches with behavioral references written in the
testbench. The top-level testbench runs whole jobs from case files written by
the integer model and checks memory, completion records, registers and bus
rules. No check uses the design as its reference.

The bound checker modules of the RTL run in every simulation, and a failed
assertion ends the run. A reset may last a single cycle, so every property
that looks back with ``$past``, ``$stable``, ``$rose`` or ``$fell`` is held
off until each cycle it reaches back to is out of reset.
``reset_one_cycle`` drives such resets in every pass kind.

The verification layers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Layer
     - Reference
     - Checked
     - Folder
   * - Model self-checks
     - scalar Python, exact fractions, SciPy
     - the integer model against the algorithm document
     - ``dv/model``
   * - Accuracy
     - float64 model
     - endpoint error of the integer algorithm
     - ``dv/model``
   * - Unit testbenches
     - behavioral reference in each testbench
     - one unit, including back-pressure, flush and extremes
     - ``dv/unit/<unit>``
   * - Top-level testbench
     - case files of the integer model, Interface Datasheet rules
     - memory contents, results, registers, AXI and APB rules
     - ``dv/tb``

``make test`` runs the model checks, the unit testbenches and the top-level
tests. The tests that run 1280x800 jobs on the RTL are run by ``make perf``.
A test named in the known-issue list of the test runner still runs and is
reported, but does not fail the run.

2 Reference models
==================

2.1 Integer model
-----------------

``sgof_model.py`` uses NumPy int64 arrays indexed [y, x] and no floating
point. Products reach 47 bits (``Nr * (1024 + m)`` shifted up by four), well
inside int64. A pyramid is a list whose level 0 is the 8-bit frame (uint8)
and whose levels 1 and up are Q8.8 samples (uint16), as they are stored in
memory. Every level function takes Q8.8 samples, so level 0 enters as
``256 * frame``, and a sample outside 0 to 65535 is refused with an error.
Its public functions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 42 18 40

   * - Function
     - Algorithm section
     - Result
   * - ``frame_samples(frame)``, ``level_samples(pyramid, l)``
     - 2
     - Q8.8 samples of a frame (``256 * frame``) or of level l
   * - ``pyr_down(samples)``, ``build_pyramid(frame, levels)``
     - 2
     - next level from Q8.8 samples (uint16), the pyramid of a frame
   * - ``upsample(cu, cv, width, height)``
     - 3.1
     - initial flow (wu, wv) of the finer level
   * - ``warp(i2, wu, wv)``
     - 3.2
     - J in Q8.8 from Q8.8 I2
   * - ``gradient_sums(i1, j)``, ``round_gradient(g)``
     - 3.3
     - exact (Gx, Gy, Gt) of Q8.8 samples, ``sat(rnd(g, 6), 13)``
   * - ``gradients(i1, j)``
     - 3.3
     - (Ex, Ey, Et), rounded by 6 bits and saturated to 13
   * - ``recip(d)``, ``recip_table()``
     - 3.4
     - (e, m), the 64 table values T[i]
   * - ``invariants(ex, ey, et, wu, wv, alpha2)``
     - 3.4
     - (C, e, m)
   * - ``pack_record``, ``unpack_record``
     - 3.4
     - 64-bit invariant record
   * - ``jacobi(u, v, ex, ey, c, e, m, k)``
     - 3.5
     - flow after iteration k (1-based)
   * - ``run_level(i1, i2, wu, wv, alpha2, iters)``
     - 3.5, 3.6
     - level result and the records of the level
   * - ``run_job(prev_pyr, new_frame, desc, pyr_levels)``
     - 2 to 3.6
     - level-0 flow words, new pyramid levels, per-level flow
   * - ``pyramid_size``, ``pyramid_offsets``, ``work_size``
     - Interface Datasheet 5.2
     - buffer sizes, and offset and stride ``R16(2 W_l)`` of each level
   * - ``validate(regs, pyr_levels, max_width)``
     - Interface Datasheet 3
     - DONE or INVALID with the broken rules

``run_job`` takes the descriptor as the staging register values or as named
fields. A zero ALPHA2 field is used as one. The result does not depend on
NUM_STAGES, so one case serves every build with the same PYR_LEVELS and a
MAX_WIDTH at least the frame width.

Given a ``stats`` dictionary, ``run_job`` counts the cover points of section
6. It also counts ``grad_sat``, the pixels where Ex, Ey or Et saturates. That
counter is not a cover point, because no job reaches it: B = J never exceeds
255 * 256, because level 0 and the levels the engine builds do not, so even a
previous level of 65535 samples keeps every sum within 261,630 (Ex up to 4088),
below the 262,112 at which rounding gives 4096. The saturation is checked by
the self-checks on the gradient function alone.

2.2 Float64 model
-----------------

``sgof_float.py`` runs the same levels, bilinear upsample on the same grid,
warp with clamped texel indices, 2x2x2 gradients, neighbour average with
weights 1/6 and 1/12, and the same iteration counts. Its pyramid is built from
the frames without rounding, the warp and the division are exact, and the
flow is never quantized or saturated. ALPHA2 is used as ALPHA2/256 grey level
squared.

The quantization floor is the same float64 model with the flow rounded to
Q8.7 (half up) after every iteration and every upsample, run on the stored
pyramids of the integer model (the Q8.8 levels divided by 256). It shows the
error that flow storage and pyramid storage cause by themselves, without the
rounding of J, the gradients, the reciprocal and the Jacobi arithmetic.

2.3 Model self-checks
---------------------

``dv/model/test_model.py`` checks the integer model against references that
share no code with it. It prints ``model: N passed, M failed`` and exits
non-zero on a failure. Its checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Check
     - Reference
     - Pass condition
   * - Reciprocal, every D from 1 to 2^20
     - 1/D
     - relative error below 2^-10, e is the leading one
   * - Reciprocal, 10^6 random D up to 2^26-1, powers of two and neighbours
     - 1/D
     - relative error below 2^-10
   * - Reciprocal steps, table T
     - scalar Python, exact fractions
     - equal
   * - Pyramid on Q8.8 samples to 255 * 256 and to 65535, odd and even
       sizes up to 1280x800
     - ``scipy.ndimage.convolve``, nearest edge
     - equal, uint16
   * - Pyramid rounding, level 1
     - hand-computed: one sample s of weight 4 gives (4s + 128) >> 8 (s = 31,
       32, 95, 96, 65535 give 0, 1, 1, 2, 1024); a 255 pixel gives 9180 and
       1530 at level 1; convolution of the frame
     - equal, level 1 exact with no rounding, 65535 kept, a sample above
       16 bits refused
   * - Upsample, warp
     - scalar Python, ``scipy.ndimage.map_coordinates`` order 1 on random
       16-bit texels
     - equal, and J within 1/2 LSB of the bilinear sample
   * - Warp rounding
     - hand-computed: weight 128 on a texel s gives (128s + 8192) >> 14
       (s = 63, 64, 191, 192 give 0, 1, 1, 2); half a pixel between 256 and
       512 gives 384; clamped texels outside the level
     - equal, and 65535 texels give 65535
   * - Gradients, rounding and saturation
     - scalar Python on Q8.8 samples; hand-computed sums (31, 32, 33 give 0,
       1, 1; -32, -33 give 0, -1; 262,111 and 262,112 give 4095; 262,140
       saturates to 4095 and -262,140 gives -4096)
     - equal, ``grad_sat`` counted only for the saturated sums
   * - Gradient range of a job
     - every 2x2 block of A in {0, 65535} and B in {0, 65280}
     - no saturation, largest abs(Ex) 4088; 8-bit extremes give 4080
   * - Record packing, C
     - round trip, scalar Python
     - equal, C never saturated inside the gradient and flow range
   * - Neighbour average
     - exact fractions
     - Ug equal to the rounded product, within 1/2 + abs(Au)/(3 * 2^16) LSB
       of the exact mean
   * - Jacobi iteration at k = 1, 4, 5, 16, 63, 64
     - scalar Python
     - equal, on random and extreme records and flows
   * - Dither
     - exhaustive
     - every 16 consecutive iterations give each pixel the thresholds 0 to 15
       once, and 16 dithered shifts of any value g sum to g
   * - Smooth flow u = x(x+1)/2 LSB, flat region, 64 iterations
     - 64/3 LSB
     - centre mean within 25 % of 64/3 (a fixed half gives zero)
   * - Whole job, register descriptor, pyramid-only job
     - the model's own level functions
     - level chaining and field decoding equal
   * - Model against the true motion
     - ``acc_translate``, ``acc_rotate`` at 320x200
     - mean endpoint error below 0.5 px, which catches a sign error of the
       scene generator
   * - Pyramid buffer layout
     - hand-computed sizes and offsets at 1280x800, 1001x17, 1920x1080 (four
       levels), 17x16
     - equal, and a pyramid buffer may end at 2^32 but not 16 bytes past it
   * - Case files
     - files read back and re-run, 40x34 two levels and 66x70 three levels
     - memory layout, 16-bit little-endian samples, row padding, flow and
       pyramid words equal, fill of exactly the buffer, every invalid rule
       gives INVALID
   * - ``flow_error.py`` (section 4.3)
     - the model flow of a two-job case, an independent float64 run
     - the printed figures and verdict equal, a half-pixel error or swapped
       u and v fail, and a short, long or malformed dump, a missing case
       file or frame byte and a case without a flow job exit 2
   * - Target scenes
     - section 3.5
     - 1280x800 and three levels, noise frames independent, every scene
       generated at 160x100 with three levels and 16 iterations
   * - Cover points of section 6
     - named scenes
     - every model counter is reached

3 Test cases
============

3.1 Case files
--------------

``dv/model/gen_case.py <scene> --out DIR`` writes one case. A case holds a
sequence of one or more jobs. The files of job 0 have no suffix and the files
of job k carry the suffix ``_k`` (for example ``desc_1.txt``). The files are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``desc.txt``
     - one staging register write per line, ``<offset hex> <value hex>``,
       offsets 0x040 to 0x070 in order
   * - ``params.txt``
     - ``key value`` lines, listed below
   * - ``mem.hex``
     - memory preload, ``<byte address hex> <data hex>`` with up to 64 bytes
       per line at consecutive addresses, lines in no particular address
       order, no byte listed twice
   * - ``expect_flow.hex``
     - expected output flow rows in the same format, row padding not listed
   * - ``expect_pyr.hex``
     - expected new pyramid rows in the same format, row padding not listed

Every file is a byte image: a reader needs no knowledge of the sample formats
to load or compare it. The byte layout of each buffer is that of the Interface
Datasheet, section 5. Frames are one byte a pixel at the frame stride. Pyramid
levels 1 and up are Q8.8 samples of two bytes, low byte first, each level at
the offset and with the stride ``R16(2 W_l)`` of the datasheet, so a level row
holds ``2 W_l`` bytes and ``expect_pyr.hex`` lists ``2 (W_1 H_1 + ... +
W_(L-1) H_(L-1))`` bytes for PYR_LEVELS = L. Flow words are four bytes, low
byte first.

The preload holds every frame with its row padding set to 0xA5, the pyramid of
the first frame when the case does not start with a pyramid-only job (row
padding 0xA5 as well), and the output flow and new pyramid buffers of every
valid job filled with 0x5A over their whole size (``FLOW_STRIDE * H`` and
the pyramid buffer size of the datasheet), so a word that is never written
cannot match. An invalid job has empty expected files.

The file that the top-level testbench writes with ``+flow_dump=<file>`` is
read by ``flow_error.py`` (section 4.3). It holds the level-0 flow of the
last job of the case as read back from memory: one line per pixel in raster
order, each line 8 hex digits, the value ``(v & 0xFFFF) << 16 | (u & 0xFFFF)``
(the flow word), and nothing else. ``flow_error.py`` takes everything else it
needs from the case: the two level-0 frames from ``mem.hex`` at the bases and
strides of the last descriptor, ALPHA2, the iteration counts and the size
from that descriptor, and ``pyr_levels``, ``jobs``, ``kind_k`` and
``expect_result_k`` from ``params.txt``.

The keys of ``params.txt`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Key
     - Meaning
   * - ``width``, ``height``, ``pyr_levels``
     - level-0 size and the PYR_LEVELS the case was generated for
   * - ``num_stages_any``
     - 1, because the expected results hold for every NUM_STAGES
   * - ``jobs``
     - number of jobs in the case
   * - ``expect_result``, ``expect_result_k``
     - result code of job 0 and of job k
   * - ``kind``, ``kind_k``
     - ``flow`` or ``pyramid``
   * - ``max_width_min``, ``max_width_max``
     - range of MAX_WIDTH builds for which the expected results hold
   * - ``alpha2``, ``iters``, ``pixels``
     - descriptor fields and the level-0 pixel count
   * - ``scene``, ``texture_seed``, ``noise_seed``, ``noise``
     - scene and seed names
   * - ``placement``, ``top_buffer``, ``break``
     - buffer placement and the broken rule, ``none`` when unused
   * - ``invalid_reason``
     - broken rules of an invalid job 0, spaces written as underscores
   * - ``cover_<point>``
     - model cover counters of section 6, summed over the jobs

A sequence is requested with ``--jobs N``. Job k computes the flow from frame
k to frame k+1, and its previous pyramid buffer is the new pyramid buffer of
job k-1. With ``--pyr-first`` the sequence starts with a pyramid-only job on
frame 0, and no pyramid is preloaded. Each job has its own flow and pyramid
buffers, so every expected file still holds after the whole sequence has run.
``--pyramid-only`` writes a single pyramid-only job, whose unused descriptor
fields are zero.

3.2 Buffer placement
--------------------

Strides are the row size rounded up to 16 bytes, plus ``--stride-pad`` bytes.
The placement modes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Option
     - Placement
   * - ``--placement spread``
     - each buffer in its own 16 MB block from 0x1000_0000, at an offset of
       0xC40 to 0xFC0 into the block, so rows cross 4 KB boundaries
   * - ``--placement packed``
     - buffers back to back from 0x0010_0030, so a burst outside its window
       lands in a neighbouring buffer
   * - ``--top-buffer NAME``
     - the named buffer of job 0 (prev, new, prev_pyr, new_pyr, flow or work)
       ends exactly at 2^32

3.3 Invalid descriptors
-----------------------

``--break RULE`` makes the descriptor of job 0 break one rule of the Interface
Datasheet, section 3. The generator checks with ``validate`` that the result is
INVALID. A pyramid-only job ignores the rules of fields it does not use, and
its expected result is then DONE. The rules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Rule
     - Descriptor change
   * - ``iters_zero``, ``iters_over``
     - iteration count 0 at the coarsest level, 65 at level 0
   * - ``width_over``
     - width of ``--max-width`` plus 16
   * - ``height_over``
     - height 4096
   * - ``coarse_narrow``, ``coarse_short``
     - coarsest level 15 pixels wide or high
   * - ``size_zero``
     - width and height zero
   * - ``<stream>_stride_short``
     - stride 16 bytes below the row (prev, new, flow)
   * - ``<buffer>_base_align``, ``<stream>_stride_align``
     - base or stride plus 8
   * - ``<buffer>_past_4g``
     - buffer ends 16 bytes past 2^32

3.4 Seeds
---------

A seed is a readable name. Its integer is the first eight bytes of the SHA-256
digest of the UTF-8 name, read little-endian, and seeds a NumPy
``default_rng``. The noise of frame k uses the name ``<noise seed>:<k>``. The
defaults are ``texture-a`` and ``noise-a``.

3.5 Scenes
----------

A textured scene starts from white Gaussian noise on a grid covering every
position the frames sample, filtered by a Gaussian of sigma 2 px and scaled
to grey 20 to 235. The texture between grid points is its Keys cubic
interpolant. Frame k samples the texture at the positions mapped back k times
through the scene motion, then adds Gaussian noise (sigma 1.0 grey unless
stated) and is rounded to 8 bits. The motion M is affine about the frame
centre ((W-1)/2, (H-1)/2). It applies a rotation with the matrix
((cos, -sin), (sin, cos)) to (x, y), then a zoom and a translation. The true
flow of pixel p is M(p) - p for every frame pair. The scenes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Scene
     - Default size
     - Content
   * - ``acc_translate``
     - 1280x800
     - translation (+2.6, -1.4) px
   * - ``acc_rotate``
     - 1280x800
     - rotation 0.25 degree
   * - ``acc_zoom``
     - 1280x800
     - zoom 1.004
   * - ``acc_mixed``
     - 1280x800
     - rotation 0.15 degree, zoom 1.002, translation (+1.0, +0.5) px
   * - ``big_rotate_1deg``
     - 1280x800
     - rotation 1 degree
   * - ``big_zoom_1p02``
     - 1280x800
     - zoom 1.02
   * - ``big_translate_8px``
     - 1280x800
     - translation (+8, 0) px
   * - ``perf_rotate_4deg``
     - 1280x800
     - rotation 4 degrees, the cycle-target scene
   * - ``perf_translate``
     - 1280x800
     - translation (+1.5, +0.75) px
   * - ``perf_noise_pair``
     - 1280x800
     - two independent uniform noise frames, no motion to find, a worst case
       for the cycle target
   * - ``translate``, ``rotate``, ``zoom``
     - 64x64
     - (+1.3, -0.7) px, 2 degrees, 1.03
   * - ``still``
     - 64x64
     - no motion, independent frame noise
   * - ``flat``
     - 64x64
     - grey 128 in every frame, no noise
   * - ``flat_patch``
     - 64x64
     - texture with a flat centre patch of half the frame size, (+0.8, +0.4) px
   * - ``noise``
     - 64x64
     - independent uniform noise frames
   * - ``binary``
     - 64x64
     - random 0/255 pixels moved by one pixel, gradients up to 4080
   * - ``ramp_offset``
     - 64x64
     - ramp of 1/4 grey per pixel and an offset of 120 grey, ALPHA2 1, flow
       saturates
   * - ``faint_offset``
     - 64x64
     - one-grey noise and an offset of 100 grey, ALPHA2 1, the correction
       saturates
   * - ``edge_out``
     - 64x64
     - translation (+20, -14) px, flow points outside the frame
   * - ``rough_flash``
     - 1280x64
     - dim texture at grey 60 with a quarter of the usual contrast, and a
       new frame 20 grey brighter with no motion, ALPHA2 1, four
       iterations, seeds ``dim-plane`` and ``flash-noise``. The step is read
       as flow of tens of pixels along each local gradient, so the finer
       levels warp with large flow in every direction.

Every scene takes ``--width``, ``--height``, ``--levels``, ``--iters``,
``--alpha2``, ``--noise``, ``--motion tx,ty``, ``--angle`` and ``--zoom``. The
64x64 scenes default to three levels, 16 iterations per used level and an
iteration count of zero on unused levels, which the engine must ignore.

The 1280x800 scenes default to three levels and 16 iterations, and take the
options of the target tests (``--iters 16`` or ``--iters 8``). Each of them
also runs at a reduced size for top-level tests with ``--width`` and
``--height``, for example ``gen=perf_rotate_4deg,--width,160,--height,100``
(three levels, coarsest level 40x25). The motion keeps its definition about
the frame centre, so a rotation or zoom moves the pixels of a smaller frame
less, and a translation keeps its size in pixels. The model self-check
generates every target scene (``perf_translate``, the four ``acc_`` scenes,
``perf_rotate_4deg`` and ``perf_noise_pair``) at 160x100.

4 Accuracy
==========

4.1 Fixed scene set
-------------------

The accuracy scene set was fixed before any RTL result. Every scene is
1280x800 with PYR_LEVELS 3, 16 iterations per level and ALPHA2 25600
(alpha^2 = 100 grey level squared). The set is ``acc_translate``,
``acc_rotate``, ``acc_zoom`` and ``acc_mixed`` (section 3.5). Their motion
stays within about 4 px at level 0, which is 1 px at the coarsest of three
levels, the range where one linearization of the brightness constraint holds.
Larger motion measures the capture range of the algorithm rather than the
error of its integer arithmetic.

The larger motions ``big_rotate_1deg``, ``big_zoom_1p02``,
``big_translate_8px``, ``perf_rotate_4deg`` and ``perf_translate`` are run
and listed by the same script, marked as outside the fixed set. They never
change its exit code.

4.2 Figures and targets
-----------------------

``dv/model/accuracy.py`` runs both models on every scene and prints one line
per scene. It exits non-zero when a scene of the fixed set misses a target.
With ``--quick`` it runs the fixed set alone at 320x200. The figures are
listed below. Endpoint errors are taken over every level-0 pixel.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Figure
     - Definition
     - Target
   * - mean
     - mean endpoint error of the integer model against float64
     - 0.03 px
   * - max
     - largest endpoint error of the integer model against float64
     - 0.25 px
   * - floor mean, floor max
     - the same for the quantization floor (section 2.2)
     - none
   * - inner mean, inner max
     - the integer model with an 8 px border left out, for information
     - none
   * - truth model, truth float
     - mean endpoint error of each model against the true motion
     - none

The accuracy figures are measured by ``make test`` (test ``model_accuracy``),
and the measured values are listed in section 4.4 of the Sungrebe-OF
Algorithm document.

``dv/model/accuracy.py --textures N`` runs the four motions of the fixed set,
at its size and settings, on N other textures, with the texture and noise
seeds ``texture-sN`` and ``noise-sN``, and applies the targets of the fixed set
to every scene. It runs in ``make perf`` (``accuracy_textures``, N = 12,
about three minutes) and fails there, as a listed known issue, because the
maximum passes 0.25 px in 8 of the 48 scenes, at pixels near the frame
border (section 4.4 of the Sungrebe-OF Algorithm document).

4.3 Engine endpoint error
-------------------------

``dv/model/flow_error.py --case DIR --flow FILE [--targets]`` measures the
endpoint error of the flow that the engine wrote, from the dump of the
top-level testbench (section 3.1), against the float64 model of the last job
of the case. It rebuilds that flow from the two level-0 frames, ALPHA2, the
iteration counts and PYR_LEVELS recorded in the case, and prints one line:

.. code-block:: text

   flow_error: <scene> mean <m> px max <x> px (targets mean 0.03 max 0.25): PASS|FAIL

The targets are those of section 4.2, over every level-0 pixel. The script
exits with 1 on FAIL when ``--targets`` is given, and with 2 when a file it
needs is missing or cannot be parsed: a dump without exactly one 8-digit hex
line per pixel, a case file missing, a frame byte not in ``mem.hex``, or a
last job that is not a flow job expected DONE. ``--model-dump FILE`` writes
the integer model's expected flow of the same job (from ``expect_flow_k.hex``)
in the dump format, so the script can be run without a simulation, and a
dump of an engine that matches the model word for word gives the same
figures. On the 1280x800 ``perf_translate`` case with 16 iterations the model
dump gives mean 0.0050 px and max 0.1173 px, the figures of
``model_accuracy`` for that scene. At 160x100 with three levels and 16
iterations the target scenes other than ``perf_noise_pair`` give means of
0.005 to 0.006 px and maxima of 0.03 to 0.14 px. Noise frames have no motion
to find, and ``perf_noise_pair`` misses the targets (mean 0.049 px, max
10.7 px at 1280x800).

4.4 Motion range
----------------

``dv/model/accuracy.py --motion-range`` measures the translation that the
integer algorithm tracks. It runs the ``acc_translate`` texture at its size
(1280x800, three levels, 16 iterations, ALPHA2 25600) with a translation
(t, 0) for t from 0.5 px in steps of 0.5 px up to 12 px (``--step``,
``--limit``, and ``--width`` and ``--height`` for other sizes). A translation
is tracked when the mean endpoint error of the integer model against the true
motion is below 0.25 px. The script prints the figure of every step, with
the float64 model's for comparison, and the largest t before the first
translation that is not tracked. It runs in ``make perf`` (``motion_range``)
rather than ``make test``, because the scan takes about one and a half
minutes. The measured range is listed in
section 4.4 of the Sungrebe-OF Algorithm document.

5 Test list
===========

5.1 Model and units
-------------------

The tests of the models and of the units are listed below, with the list
that holds them.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Test
     - List
   * - Integer model against the specification
     - ``model_self_check``
     - ``dv/model/tests.txt``
   * - Accuracy against float64
     - ``model_accuracy``
     - ``dv/model/tests.txt``
   * - Reciprocal, exhaustive to 2^20 and random to 2^26
     - ``recip_exhaustive_barn_owl``, ``recip_random_little_egret``
     - ``dv/unit/recip/tests.txt``
   * - Pyramid at every level count, odd sizes, gaps, flush
     - ``levels*`` tests
     - ``dv/unit/pyr/tests.txt``
   * - Gradients and invariant terms, widths 1001, 501, 251, 17
     - ``grad_*``
     - ``dv/unit/grad/tests.txt``
   * - Jacobi stages, every active stage count, smooth flow, flush
     - ``stage_*``, ``iter2_*``, ``iter4_*``, ``iter8_*``
     - ``dv/unit/iter/tests.txt``
   * - Warp, cache fills, flow outside the frame
     - ``warp_*`` tests
     - ``dv/unit/warp/tests.txt``
   * - DMA bursts, 4 KB and row ends, windows, errors and their report
       latency, stop, AR waits, read slot turn-around
     - every test of the list
     - ``dv/unit/dma/tests.txt``
   * - Registers, queue, completion FIFO, sequencer
     - every test of the list
     - ``dv/unit/ctrl/tests.txt``

5.2 Top level
-------------

The top-level tests are listed below. Each compares memory with a case of the
integer model or checks a rule of the Interface Datasheet. They are in
``dv/tb/tests.txt``, and the target tests in ``dv/tb/tests_perf.txt``.

The pyramid levels 1 and up of every job are compared as 16-bit Q8.8 samples,
and the flow and every other expected byte of the case after them. A test
fails when its cycle watchdog ends the run. The limit is sized from the case
(three clocks a pixel per pass, one more in a first pass and a margin per
pass, times the job runs of the test, scaled up under random ready) unless
the test line gives ``+max_cycles``. Every pass writes as it goes, so a job
that is queued or active while no W beat is seen for 50,000 cycles ends the
run earlier, whether the bus is still or busy with reads.

The bus model checks the quiet window after a failure (Sungrebe-OF Interface
Datasheet, section 4.2). It ends the run when a read or write burst starts
six or more cycles after the first R beat that carries the injected error,
the B handshake that carries it, or the PREADY cycle of an abort write, which
the testbench takes from its APB monitor. ``+quiet_slack=N`` moves the limit
to N cycles, and a value above six ends the run, so that a test line cannot
loosen the check. No test of the lists sets it, and it serves only to
measure how many cycles the design has to spare. The R path has the least
to spare at a bus latency of one cycle, so ``bus_error_r_slverr_l2`` and
``bus_error_r_slverr_later_l0`` are also run at that latency.

The bus model also checks that every burst lies in the rows of a buffer that
its stream may use, and that WSTRB of every write beat is set on exactly the
bytes inside the row. The invariant records of every level start at the work
base with the level's own stride (Sungrebe-OF Interface Datasheet, section
5.2), so their addresses cannot tell the levels apart. A records burst is
therefore checked against the records of the level of the pass in progress
only. The model takes that level from the last read of a buffer that belongs
to one level (new frame, new pyramid level, I1, flow or coarse flow). This
level is right for every records write, because a pass reads its inputs
before its first write and starts only after every write of the pass before
it has been acknowledged (Sungrebe-OF Interface Datasheet, section 4.1).

With ``+flow_dump=<file>`` the testbench writes the level-0 flow of the last
job, read back from memory, one pixel a line in raster order as eight hex
digits (v in bits 31:16, u in bits 15:0). A test line with ``post=<args>``
then runs ``dv/model/flow_error.py --case <case> --flow <file> <args>`` after a
passing simulation, and the test fails if the script fails or is missing.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Feature
     - Case or stimulus
     - Tests
   * - One-level jobs, word for word
     - 64x64, 1001 wide, 16x16, iterations 1, 8, 9, 16, 64
     - ``one_level_*``
   * - Independence of NUM_STAGES
     - one case on NUM_STAGES 2, 4 and 8
     - ``one_level_stages_2``, ``_4``, ``_8``
   * - Back-pressure and latency
     - random ready on every channel, 100-cycle read latency, reordered and
       interleaved read data
     - ``one_level_random_ready*``, ``one_level_latency_*``
   * - Flat region
     - ``flat``, ``flat_patch``
     - ``one_level_flat*``
   * - Multi-level jobs
     - PYR_LEVELS 1 to 4, MAX_WIDTH 320, 1280, 1920, 16x16 coarsest level,
       counts not a multiple of NUM_STAGES
     - ``levels_*``, ``max_width_*``, ``iters_not_multiple_of_*``
   * - Records of every level from the work base
     - 121x121, four levels, five iterations on the 1920/4/4 build, so that
       the records rows of the levels end at different columns
     - ``levels_4_width_121``
   * - Flow outside the frame, saturated flow
     - ``edge_out``, ``ramp_offset``, ``faint_offset``
     - ``flow_outside_frame``, ``flow_saturated``
   * - Frame sequence reusing the kept pyramid
     - ``--jobs 3 --pyr-first``
     - ``sequence_*``
   * - Pyramid-only job
     - ``--pyramid-only``
     - ``pyramid_only_*``
   * - Invalid descriptors, no memory traffic
     - every ``--break`` rule
     - ``invalid_*``
   * - Buffer ending at 2^32
     - ``--top-buffer`` for each buffer
     - ``buffer_ends_at_4g_*``
   * - Bus errors
     - SLVERR and DECERR on R and B, at each level and in the pyramid pass;
       SLVERR on R (flow reads) and on B (flow writes) in a later pass
     - ``bus_error_*``, ``bus_error_*_later_*``
   * - Abort, drain and hold
     - abort mid-level then a checked job, push in the drain and in the latch
       cycle, clear in the drain, abort while idle and in the completion
       cycle
     - ``abort_*``
   * - Queue and completion FIFO
     - push to a full queue, full completion FIFO, back-to-back done and
       invalid jobs, staging writes during a job
     - ``queue_full``, ``cpl_fifo_full``, ``back_to_back_done_invalid``, ``staging_during_job``
   * - Push in the cycle a job starts, four queued
     - pushes one cycle before, in and after the start cycle, placed by
       cycle after a reset; only the earlier one is refused
     - ``push_at_start_queue_full``
   * - Requests swept across a start, a completion or a failure latch
     - a push with four queued across the start of a job, an abort across
       the completion cycle, and a push and an abort across the latch of a
       SLVERR on R and of a SLVERR and a DECERR on B (section 5.6)
     - ``push_sweep_across_start``, ``abort_sweep_across_completion``,
       ``failure_latch_sweep_*``
   * - Abort at every pass start
     - a reference run of a 31x31 two-level job on the 320/4/2 build marks
       the cycles in which no burst is outstanding or requested, and an
       abort is written in each of the 16 cycles before the end of every
       quiet gap of at least 8 cycles, which covers the cycle in which the
       sequencer launches each pass. Every run ends ABORTED with its record
       at most nine cycles after the last R beat or B handshake or eleven
       after the abort write, whichever is later, with the checkers on, and
       the job then runs DONE and matches the model
     - ``abort_pass_window_320_4_2``
   * - Interrupts
     - enable, mask, W1C
     - ``interrupts``
   * - Interrupt cause set and cleared in one cycle
     - W1C of DONE one cycle before, in and after the completion cycle;
       DONE and ``irq_o`` stay set for the first two
     - ``irq_set_and_clear_same_cycle``
   * - APB back-to-back transfers
     - no idle cycle between transfers; on the bare top, exactly one wait
       state on every transfer and three cycles a transfer
     - ``apb_back_to_back_*``
   * - APB BFM against wait states
     - a behavioral subordinate with none to three wait states and a poison
       PRDATA and PSLVERR in its wait cycles, back to back and with idle
       cycles, PSTRB, PSLVERR, reset in a wait cycle
     - ``apb_bfm_wait_states``
   * - APB wait state on every register
     - reads and writes of every register and of every word outside the
       map, with none, one and three idle cycles between transfers, every
       PSTRB pattern on the staging registers, W1C with and without byte
       lane 0, a refused push, ``irq_o`` after an IRQ_ENABLE write
       (section 5.6)
     - ``apb_one_wait_state_map``
   * - Transfer ended by reset
     - a reset of one cycle in the setup, first and second access cycle of
       a staging, IRQ_ENABLE and CTRL.PUSH write, then a read in the first
       cycle after reset, every register at its reset value, no VALID for
       200 cycles and a checked job (section 5.6)
     - ``apb_reset_ends_transfer``
   * - Reset
     - reset with bursts outstanding, APB access in the first cycle after
       reset, then a checked job
     - ``reset_mid_traffic``
   * - Reset in each pass kind
     - reset half way through the pyramid pass, a first pass and a later
       pass; APB access in the first cycle after reset, every register at
       its reset value, no VALID for 200 cycles, then a checked job
     - ``reset_in_*``
   * - Reset of one cycle in each pass kind
     - twelve resets of one cycle, the pass kind in turn and the level and
       cycle drawn from a named seed among the cycles with read and write
       bursts outstanding in a reference run, which every run after a reset
       repeats because the bus model is seeded again by the reset (read
       latency 4, write latency 3, random ready); an APB read from the
       first cycle after each reset with PREADY in the third, then a checked
       job; on the builds 1280/8/3, 320/2/1 (first and later passes) and
       1920/4/4
     - ``reset_one_cycle``, ``reset_one_cycle_320``,
       ``reset_one_cycle_1920``
   * - Endpoint error of the engine's flow
     - ``acc_translate``, ``acc_rotate``, ``acc_zoom``, ``acc_mixed`` at
       320x200, three levels, 16 iterations, word for word and against
       float64 with ``flow_error.py --targets``
     - ``acc_*_320x200``
   * - Cycle count for rows under 256 bytes
     - 64x64, three levels, 16 iterations, 100-cycle read latency, against
       the bound of section 5.3
     - ``cycles_64x64_three_levels``
   * - Passes at the AXI port
     - every ``case_job`` and ``sequence`` test, and ``rough_flash`` at
       320x32, two levels, nine iterations, with random ready, reordered
       and interleaved read data (section 5.4)
     - ``fill_rules_rough_random_ready``
   * - First-pass rate on rough flow
     - ``rough_flash`` at 1280x64, three levels, 100-cycle read latency,
       against ``max(R, 128) / 8 + 1`` cycles a pixel at the measured
       round trip R (section 5.4)
     - ``first_pass_rough_flash_1280``
   * - Cycle and traffic targets
     - ``perf_translate``, the four fixed accuracy scenes,
       ``perf_rotate_4deg`` and ``perf_noise_pair`` at 1280x800, three
       levels, 100-cycle read latency, 16 iterations (cycles and bytes), and
       ``perf_translate`` at 8 iterations (bytes), in ``make perf``; the fixed
       scenes also against float64
     - ``perf_*``

5.3 Rate for rows under 256 bytes
---------------------------------

``cycles_64x64_three_levels`` runs a 64x64 job of three levels with 16
iterations a level on the default build (NUM_STAGES 8), with a read latency of
100 and a write latency of 20 in the bus model. The testbench computes the
bound of the Sungrebe-OF Interface Datasheet, section 7.1, term by term from
the descriptor and the bus settings, and prints it as the target of
``cycles_64x64_3_levels_16_iters``. The bus model registers R and B, so the
testbench takes L and Lw one cycle longer than the settings. It counts the
read and write bursts of every stream from the buffer addresses, with the
splits at 4 KB boundaries. The bound holds only while every I2 row is filled
once in each first pass, so the test fails if the job takes more line-fill
beats than that.

The bound of this job is 20,540 cycles, and the job takes 19,845, both as
``make test`` (``cycles_64x64_three_levels``) prints them.

The breakdown below is a one-off measurement. It was taken once, with probes
bound into the testbench of a local build, and no make target measured it:
``make test`` runs ``cycles_64x64_three_levels`` without those probes, and
the test checks the cycles of the whole job, not the figures per pass. It
was taken before the descriptor check issued one product a clock, before the
pyramid stages stopped running a replicated row at an even height and before
the read slot turn-around was shortened, and that run took 19,970 cycles, as
the test did then. It is listed below, per pass, in cycles from the pass
start.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 14 12 12 22

   * - Pass
     - First beat at the head
     - Pixels
     - Pads and chain latency
     - Write tail
     - Start to next start
     - Terms of the bound
   * - pyramid
     - 112
     - 4,159
     - 113 (replicated rows)
     - 28
     - 4,416
     - 4,497
   * - level 2, first
     - 132
     - 267
     - 153 + 170
     - 30
     - 756
     - 914
   * - level 2, later
     - 120
     - 448
     - 136 + 154
     - 30
     - 892
     - 986
   * - level 1, first
     - 263
     - 1,087
     - 297 + 170
     - 34
     - 1,855
     - 1,938
   * - level 1, later
     - 128
     - 1,030
     - 264 + 154
     - 34
     - 1,614
     - 1,778
   * - level 0, first
     - 279
     - 4,240
     - 585 + 170
     - 42
     - 5,320
     - 5,458
   * - level 0, later
     - 128
     - 4,096
     - 520 + 154
     - 42
     - 4,943
     - 4,945

In that run the job started its first pass 174 cycles after it was taken.
The descriptor check now takes 21 cycles, and with that change alone the job
took 19,817 cycles, 153 fewer, which is exactly the difference. The pyramid
stages of this job no longer run their replicated rows of 65 and 33 slots,
and the job takes 98 cycles fewer again. Every pass starts five cycles after
the last B handshake of the pass before it, and the completion record
followed the last B handshake by three cycles, five since the job handshake
was registered. The write tail is counted from the last
element that enters a write channel to the last B handshake. A first pass
takes 11, 63 and 144 cycles over one pixel a clock at levels 2, 1 and 0, each
within its line-fill beats (32, 128 and 256). The later pass of level 2 is
limited by its reads, and its 33 read bursts, one of them split at a 4 KB
boundary, take five rounds. The longest line fill of the job took 124 cycles
from its issue in the tag stage to its last beat written, inside the 128
cycles that the first-pass terms need.

The breakdown also found a cost that the Sungrebe-OF Microarchitecture did
not then state. A channel read burst freed its slot one cycle after the
registered R beat, and the next burst is issued through the AR register, so
the next burst on a slot took its AR handshake three cycles after the last R
beat of the one before. The arbiter now counts a slot free in the cycle its
last beat is in the R register, so the turn-around is two cycles, the R
register and the AR register. The microarchitecture (section 4) and the rate
bound of the Sungrebe-OF Interface Datasheet, section 7.1, state the two
cycles, and the DMA test ``slot_turn`` checks them on bursts that wait for a
slot. The history of the bound in the Sungrebe-OF Interface Datasheet,
section 7.1, gives this change with the others that the breakdown led to,
the descriptor check of 14 cycles for each buffer product and the replicated
row of every pyramid stage.

The bound was also computed, outside the test lists, for the recorded cases
of the other one-level and three-level tests that run at full bus rate. It
held for 23 of the 25. In ``one_level_latency_300`` the job took 8,836
cycles against 7,545, because at a read latency of 300 a line fill takes over
300 cycles and the first pass takes 107 cycles a row of 48 pixels, outside
the fill round trip that the bound needs. In ``noise_three_levels`` the first
passes read 457 line-fill beats, more than the 416 of rows filled once, so
the bound does not apply and the check stopped the run.

5.4 Passes at the AXI port
--------------------------

The testbench places every read burst in a pass by its ARID and the buffer
it reads, after the read ID table of the Sungrebe-OF Interface Datasheet,
section 1.2. The reads of each pass are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - ARID
     - Pyramid pass
     - First pass of level l
     - Later passes of level l
   * - 0
     - new frame
     - I1 of level l
     - flow of level l
   * - 1
     - none
     - flow of level l+1
     - records of level l
   * - 2
     - none
     - I2 of level l (the new frame at level 0, the new pyramid above it)
     - none

Later passes of one level read the same streams, so they are seen as one
span. The rules below are checked in every ``case_job`` and ``sequence``
test.

* Every read belongs to one stream of the table for the job's descriptor.
* The passes follow the order of the datasheet, section 4.1. The pyramid
  pass comes first when PYR_LEVELS is above one, then each level from the
  coarsest runs its first pass and, when its iteration count exceeds
  NUM_STAGES, its later passes. No other pass is seen.
* No read or write is outstanding when a pass sends its first read, because
  a pass starts only after every write of the pass before it has been
  acknowledged.
* A line fill reads one to four beats of one row of I2, since a cache line
  holds 64 bytes (Sungrebe-OF Microarchitecture, section 5).

The memory model checks the other AXI rules that the line fills share with
the channel reads in every test. These are the outstanding limits per read
ID, the AR payload held until ARREADY, RREADY held while a read is
outstanding and the buffer window of every burst.

A pass cannot start before the last B response of the pass before it, and
it ends with its own last B response. The cycles of a first pass are
therefore counted from the last B response before it, or from the push for
the first pass of a job, to its own last B response. With
``+first_pass_target=<cycles>`` the testbench divides them by the pixels of
the level and checks the result against the target. With
``+first_pass_bound`` it checks each first pass against the worst case that
the Sungrebe-OF Interface Datasheet, section 7, states at the pass's own fill
round trip R, ``max(R, 128) / 8 + 1`` cycles a pixel. The memory model
returns one beat per clock on R, shared by the channel reads and the fills.
The testbench takes the longest fill round trip of each pass seen at the
port, from the AR handshake to the last R beat, and adds the 6 cycles that
the warp unit spends of the stated round trip (Sungrebe-OF
Microarchitecture, section 5). A wait of a fill for the AR channel is not
seen at the port, so the round trip taken is a lower bound of the stated
one and the bound checked is never looser than the stated bound. Neither
the datasheet nor the Sungrebe-OF Microarchitecture states a bound on the
wait of a fill for the AR channel that can be observed at the chip ports, so
no such wait is checked.

The first three rules and the target check were seen to stop a run of a
copy of the testbench whose expectation had been altered, with a later pass
left out, the records stream left out, a B response not counted and a
target of one cycle a pixel. The copies are not kept. The line-fill length
rule was not tried this way.

The figures of ``first_pass_rough_flash_1280`` on the current RTL are listed
below. They were measured by ``make test`` on the default build at a read
latency of 100 cycles and a write latency of 20, with ``+first_pass_bound``.

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 22 24

   * - Level
     - Pixels
     - Fill round trip at the port
     - Cycles a pixel
     - Bound at that round trip
   * - 2
     - 5,120
     - 170
     - 1.45
     - 23.00
   * - 1
     - 20,480
     - 160
     - 2.24
     - 21.75
   * - 0
     - 81,920
     - 159
     - 3.81
     - 21.62

Each level stays far below its bound. The round trips exceed 128 cycles,
because a 100-cycle latency and the fills queued ahead on R add up, and the
bound is taken at the round trip of each pass.

An earlier run of the test by ``make test``, on an earlier RTL, gave 1.44,
2.23 and 3.78 cycles a pixel at levels 2, 1 and 0 and round trips of 170, 160
and 159 cycles. Its level-0 pass took 81,688 fills (170,673 beats) for
81,920 pixels, about one fill a pixel, not the four of the worst case, and
it appeared to be held by the 32 outstanding fills over their round trip
rather than by the R bandwidth, of which the fills used about 0.55 beat a
clock. In the runs of that time a run of the test at -O0 took 121 to 126 s of
CPU time, and 148 to 164 s on the loaded build machine.

5.5 Run time
------------

``make test`` builds one simulation model for each testbench and parameter
set, and every test of that testbench with the same parameters runs on it. A
``-G`` value equal to the default of the top module is dropped before the
build, so such a test shares the default model. The lists of ``make test``
of both engines hold 528 tests and need 54 models, no two of them alike. The Verilator runtime objects
depend only on the build options, so the first build compiles them and every
later build of the same options takes them over. The models carry the
coverage points of section 6.3, and ``make coverage`` takes their runs
instead of building again.

Builds and runs share one pool of ``JOBS`` workers, and each build compiles
its C++ with two jobs. A model's tests can start as soon as it is built. The
runner keeps the time of every build and test in ``build/run/times.json`` and
gives a free worker the ready item with the longest chain, which for a build
is its own time plus the longest test it enables. Without earlier times, as
in a clean clone, the builds come first, largest source list first, and the
tests follow in the order their models were built. The runner lists the
slowest builds and tests before its closing line.

Every task of the top-level testbench and the transfer task of its APB model
carry the ``no_inline_task`` metacomment, and a new task should carry it
too. Verilator then builds each task as a C++ coroutine of its own. Without
it, every call is copied into the calling process, and the main process
became one coroutine that a single compiler process had to translate (the
APB transfer alone was copied 1,000 times). Verilator 5.052 flags these
tasks with IMPURE because they reach variables outside themselves, and
``dv/tb/sgof_tb.vlt`` waives the warning for the testbench files only. The
default top-level model with coverage, built alone by ``run_tests.py``
before and after the change, is compared below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Tasks inlined
     - Tasks apart
   * - Generated C++
     - 536,000 lines
     - 228,000 lines
   * - Largest function
     - main process, 388,000 lines
     - ``test_case_job``, 23,000 lines
   * - Build CPU time (user and system)
     - 230 s
     - 119 s
   * - Build wall time
     - 160 s, load average 4 to 7
     - 101 s, load average 13 to 14

When the tasks were built apart, the top-level list held 130 tests on seven
parameter sets and testbenches. Each of them was also run on models built
from the sources before the change, and all 130 wrote the same logs on both,
including the cycle counts, the endpoint errors and the simulated time at the
end, apart from paths and source line numbers. The ten top-level tests added
since, which bring ``dv/tb/tests.txt`` to 140 tests on eight parameter sets
and testbenches, and the 11 tests of ``dv/tb/tests_perf.txt`` were not part
of that comparison.

The lists of ``make test`` and ``make perf`` are as section 5.2 gives them.
No test was moved out of ``make test`` or dropped to shorten it. The longest
tests each check a case that no shorter test of ``make test`` covers in
full. ``max_width_1920`` runs the only rows of 1920 pixels at the top level,
``warp_rotate_cycles`` measures the warp rate on a whole 1280x800 frame, and
``first_pass_rough_flash_1280``, ``model_accuracy`` and the four
``acc_*_320x200`` tests give the figures of sections 5.4, 4.2 and 4.3.

The latest timed runs of the checks are two ``.ci/run`` runs of the current
RTL and testbench, each on a clean clone with an empty HOME: one on all
eight cores of the build machine, and then one alone, pinned with
``taskset`` to two cores so that ``nproc`` gave 2 and every step ran two
workers. Their steps are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 22 22 34

   * - Step
     - Eight cores
     - Two cores
     - Result, both runs
   * - ``make lint``
     - 25 s
     - 22 s
     - passed
   * - ``make elab``
     - 44 s
     - 54 s
     - passed
   * - ``make test``
     - 500 s; 54 model builds of 1,176 s and 530 runs of 2,109 s summed
       over eight workers
     - 1,577 s
     - 529 passed, 0 failed, and ``sgm_quality_320`` failed as a listed
       known issue
   * - ``make coverage``
     - 9 s
     - 8 s
     - 31 and 4 passed
   * - ``make formal``
     - 892 s
     - 1,198 s
     - 24 passed
   * - ``make mutants``
     - 335 s
     - 682 s
     - 30 and 30 passed
   * - whole run
     - 30.2 min
     - 59.0 min
     - exit 0

The project aims at about ten minutes for ``make lint``, ``make elab`` and
``make test`` together, about half an hour more for ``make coverage``,
``make formal`` and ``make mutants`` together, and the whole of CI within two
hours on a 2-core machine. On eight cores the first three took 9.5 min and
the other three 20.6 min. On two cores the first three took 27.5 min, well
past the ten-minute aim, and the whole run 59.0 min, inside the two hours.
The two cores were part of the build machine, idle but for the run, not a
separate 2-core machine.

5.6 APB timing and requests placed by cycle
-------------------------------------------

Every APB transfer has one wait state (Sungrebe-OF Interface Datasheet,
section 1.1). The BFM holds the access phase until PREADY is high and takes
PRDATA and PSLVERR in that cycle. ``apb_bfm_wait_states`` checks it against a
behavioral subordinate that drives a poison PRDATA and the wrong PSLVERR in
its wait cycles, so a BFM that samples early fails. A monitor in the testbench counts the wait
states of each transfer, and with ``+apb_wait_states=N`` it ends the run at
the first transfer with another count. ``apb_one_wait_state_map`` and
``apb_reset_ends_transfer`` give N = 1, and after every transfer of their
register checks they compare what the BFM took with the bus in the PREADY
cycle. A transfer that reset ends
before PREADY is given up by the BFM, which ends the run unless the test
expects it.

A write acts in the second cycle of its access phase, the one in which
PREADY is high (Sungrebe-OF Interface Datasheet, section 1.1). The testbench
places a write by that cycle: a CTRL or IRQ_STATUS write by the cycle in
which PSEL, PENABLE and PREADY are high, and an IRQ_ENABLE write in
``apb_one_wait_state_map`` by its first access cycle plus one, which is the
PREADY cycle because the monitor ends the run at any transfer without
exactly one wait state. ``apb_one_wait_state_map`` checks the timing on
IRQ_ENABLE. With ERROR set in IRQ_STATUS, ``irq_o`` must change exactly two
cycles after the cycle in which a write that enables ERROR acts, and again
two cycles after the cycle in which a write that masks it acts, because the
register is written at the end of that cycle and ``irq_o`` is registered
from it.

The cycles in which a job starts and completes and in which a failure is
latched are not seen at any port. The sweep tests derive them as listed
below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cycle
     - Derived from
   * - Completion
     - The first cycle with ``irq_o`` high, less two. IRQ_STATUS is written
       at the end of the completion cycle and ``irq_o`` is registered from
       it.
   * - Start
     - The completion cycle less CPL_CYCLES, plus one.
   * - Failure latch of a bus error
     - The first cycle in which a push is refused and the last in which an
       abort ends the job ABORTED. The two sweeps must agree.

Each sweep replays one run from reset with the request moved by one cycle,
two cycles either side of the derived cycle for a start or a completion, and
from two cycles before to eight after the R beat or B handshake of the error
response for a failure. A reference run without the request gives the cycle,
and every later run whose ports still show it must give the same one. The
runs one cycle before, in and after the derived cycle must all be present.
The outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``push_sweep_across_start``
     - With one job active and four queued, a push before the start of the
       next job is dropped with PSLVERR and STICKY bit 0. A push in the start
       cycle or later is accepted and its job completes DONE.
   * - ``abort_sweep_across_completion``
     - An abort before the completion cycle ends the job ABORTED with the
       hold set. An abort in the completion cycle or later is ignored, so the
       record is DONE with the CPL_CYCLES of the reference run, only DONE is
       set in IRQ_STATUS and the hold stays clear.
   * - ``failure_latch_sweep_r_slverr``
     - A push before the latch is accepted and is dropped with the queue, so
       no job runs after the clear. A push in the latch cycle or later is
       refused with PSLVERR and STICKY bit 1. An abort up to the latch cycle
       gives ABORTED with address zero, and a later one leaves BUS_ERROR with
       the address of the failing burst. The error is a SLVERR on an I1 read
       half way down level 0, and the latch falls four cycles after the R
       beat that carries it, as the datasheet states.
   * - ``failure_latch_sweep_b_slverr``, ``failure_latch_sweep_b_decerr``
     - The same outcomes for a SLVERR or a DECERR on the B response of a
       flow write half way down level 0. The latch falls four cycles after
       the B handshake, as the datasheet states.

``push_at_start_queue_full`` and ``abort_at_completion`` check the first two
cases with fewer runs. The first takes the start of a job from idle as the
cycle after its push to find the delay of ``irq_o``, which it allows to be one
or two cycles. The second starts aborts in the six cycles before ``irq_o``
rises and allows the first ignored one to lie one or two cycles before it.
``abort_push_in_latch_cycle`` writes the push and the abort in one transfer,
which meets the latch of the abort.

The failure sweeps check the outcome of every run against the latch cycle
that the datasheet states, and only then compare it with the derived cycle,
so a latch one cycle early or late fails in the run that meets it.

6 Cover points
==============

6.1 Model counters
------------------

The integer model counts the arithmetic corner cases of every job it runs, and
``gen_case.py`` writes the counts to ``params.txt``. ``model_self_check``
fails if the scene named below does not reach its point. The cover points are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Counter
     - Event, counted per pixel of a level (and per iteration for t, cu and u)
     - Scene
   * - ``warp_outside``
     - warp sample position outside the level
     - ``edge_out``
   * - ``grad_extreme``
     - abs(Ex) or abs(Ey) equal to 4080
     - ``binary``
   * - ``alpha2_only``
     - Ex = Ey = 0, so D = ALPHA2
     - ``flat``
   * - ``upsample_sat``
     - initial flow saturated by the upsample
     - ``ramp_offset``
   * - ``t_shift_up``
     - e below 4, t shifted up
     - ``ramp_offset``
   * - ``t_sat``
     - t saturated to 32 bits
     - ``ramp_offset``
   * - ``corr_sat``
     - cu or cv saturated to 20 bits
     - ``faint_offset``
   * - ``flow_sat``
     - u' or v' saturated to 16 bits
     - ``ramp_offset``

Two saturations of the algorithm cannot occur. C stays inside 23 bits for any
gradient and flow, and the Q8.7 neighbour average ub stays inside 16 bits
because 87381 is below 2^20/12. The cover points of the control and memory
paths are given in section 6.2.

6.2 Engine cover points
-----------------------

The module ``sgof_cover`` is bound into ``sgof_top`` and ``sgof_cover_burst``
into every ``sgof_dma_burst``. Both are kept in ``dv/coverage`` and are
compiled into the top-level builds of ``make coverage`` only. Each point is a
cover property, counted once per clock cycle in which its event holds outside
reset. Verilator counts cover properties with ``--coverage-user``, and the
counts are read from the merged coverage data because ``get_coverage()``
returns 0 in Verilator. A point that no top-level test reaches fails
``make coverage``. The points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Event
   * - ``c_pass_pyramid``, ``c_pass_first``, ``c_pass_later``
     - a pass of that kind starts
   * - ``c_stages_1`` to ``c_stages_8``
     - a first or later pass starts with that many active stages. Counts
       above NUM_STAGES occur only in the builds that have them.
   * - ``c_result_done``, ``c_result_invalid``, ``c_result_bus_error``,
       ``c_result_window_error``, ``c_result_aborted``
     - a completion record with that result is written
   * - ``c_queue_full``
     - the descriptor queue is full
   * - ``c_cpl_fifo_full``
     - the completion FIFO is full
   * - ``c_fill_hit``
     - the warp cache queues a pixel with at least one of its lines cached
   * - ``c_fill_miss``
     - the warp cache issues a line fill into a set that no queued request
       reads
   * - ``c_fill_conflict``
     - the warp cache misses on a set that queued requests still read, and
       serves the pixel with a side fill
   * - ``c_error_r``, ``c_error_b``, ``c_error_window``
     - the DMA records a bus error on R, a bus error on B, or a window error
       of any channel
   * - ``c_split_4k_boundary``
     - a burst is cut at a 4 KB boundary
   * - ``c_split_row_end``
     - a burst ends at its row end with fewer than 16 beats
   * - ``c_split_16_beats``
     - a burst is cut at 16 beats with more of its row left

6.3 Code coverage
-----------------

``make test`` builds every simulation model with Verilator 5.052
``--coverage-line --coverage-user`` and C++ optimization -O0, once for each
testbench and parameter set, and each test run keeps its coverage data. The
runs are recorded with a digest of ``rtl/`` and ``dv/``. ``make coverage``
then merges the data of the passing runs of the unit lists and of the
top-level list, which are the lists that ``make test`` runs less the model
checks, with ``verilator_coverage --write``. A test with no recorded run on
the sources as they stand, or whose line has changed since, is built and run
by ``make coverage`` itself, from the same random initial state and without
the endpoint-error step, which reads no RTL. A listed known issue that fails
is left out of the merge. Only the shipped RTL counts, which is every file
that ``rtl/sgof.f`` names less the checkers. Points of one source line in
different instances and builds are added up.

Verilator 5.052 writes two kinds of points for this. A line point stands for
a block of statements or for one arm of an if, else if, else or case. A
branch point stands for one arm of a conditional operator or for either
outcome of an if without an else. The two figures are defined below.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Figure
     - Counted items
     - Covered when
   * - lines
     - every source line that a line point names
     - a point naming the line was reached at least once
   * - branch arms
     - every if, else if, else and case arm, and every branch point
     - the arm was taken at least once

Both thresholds are 90 %. Each threshold is one check of ``make coverage``,
and so is each cover point of section 6.2. The test runs are one more check,
which fails when a test that is not a listed known issue fails or writes no
data. A point of an unknown kind, an unreadable data file, a module of the
shipped RTL without any point, an exclusion that matches no point and a
change of ``rtl/`` or ``dv/`` during the run each fail the target too. The target ends
with ``coverage: N passed, M failed``. It writes the figures of every file,
the lines never run and the arms never taken to ``build/coverage/report.txt``,
and the annotated sources to ``build/coverage/annotated``.

An excluded line is named in ``dv/coverage/exclusions.txt`` by its file and
its text, with the reason, and every point of that line is left out. The text
must name exactly one line of the file. A function header excludes the whole
function. The exclusions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - File
     - Line
     - Reason
   * - ``sgof_seq.sv``
     - ``default:  ;`` of the channel setup
     - ``kind_q`` is a two-bit enum whose four codes all have their own arms
   * - ``sgof_seq.sv``
     - ``default: state_q <= SeqIdle;``
     - ``state_q`` holds only named states after reset, and the arm exists
       for the six unused codes of its four bits
   * - ``sgof_seq_geom.sv``
     - ``default:    state_q <= GeomIdle;``
     - ``state_q`` holds only named states after reset, and the arm exists
       for its unused codes
   * - ``sgof_ram_sp.sv``, ``sgof_ram_1r1w.sv``
     - the functions ``slices_of``, ``plan``, ``plan_count``,
       ``plan_banks``, ``plan_kind`` and ``plan_base``
     - they are evaluated only at elaboration to choose the RAM tiling, so
       they never run in simulation

The figures below were measured by ``make coverage`` in the CI run of
section 5.5, on the 364 simulation runs of ``make test`` of the current RTL
and testbench. Lines and branch arms are counted with the exclusions above.
The known-issue list of the test runner was empty for that run, so no run
was left out of the merge as a listed failing test.

In an earlier run the control tests ``queue_full`` and ``abort_idle`` shared
a run folder with the top-level tests of the same names, so the merge held
the data of the control tests twice and none from those two top-level tests.
The runs are now kept by list folder and name.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Measured
   * - lines
     - 98.97 % (962 of 972)
   * - branch arms
     - 99.09 % (1,204 of 1,215)
   * - cover points reached
     - every point, ``coverage: 31 passed, 0 failed``

``c_stages_6`` and ``c_stages_7`` are reached by ``one_level_iters_14`` and
``one_level_iters_15`` on the 8-stage build. ``c_result_window_error`` and
``c_error_window`` cannot be reached by a top-level test of a correct design,
because the sequencer derives every window from a validated descriptor. They
are bound into ``sgof_seq`` and ``sgof_dma``, and are reached in the control
testbench, which injects window errors from its DMA model, and in the DMA
testbench.

7 Known issues
==============

No test of the lists fails, and the known-issue list of the test runner is
empty. The checks below are met only in part, or not run, and each is
described, with its reason, in the section named.

* ``first_pass_rough_flash_1280`` runs outside the fill round trip that the
  stated first-pass worst case assumes (section 5.4).
* The bound of ``cycles_64x64_three_levels`` needs every I2 row filled once
  in each first pass, which the test checks, and a line fill returned within
  128 cycles, which it does not. Computed outside the lists for the other
  full-rate cases, it failed for ``one_level_latency_300`` and does not apply
  to ``noise_three_levels`` (section 5.3).
* No wait of a line fill or a channel read for the AR channel is checked at
  the chip ports (section 5.4). The line-fill length rule was not tried on an
  altered copy of the testbench (section 5.4).
* The cycles that the quiet window leaves to spare are measured only with
  ``+quiet_slack``, which no test of the lists sets, so no run of the lists
  measures them (section 5.2).
* The proofs cover one configuration of the stage array on tag bits, do not
  prove that a later pass gets the credit it needs to drain, and cover the
  warp tag stage alone with models of the rest of the unit (sections 8.2 and
  8.8). Two of the three planted faults were not run again on the registered
  stage (section 8.7).
* M09 is a waived mutant (section 9).

8 Formal proofs
===============

8.1 Harness
-----------

The proofs run SymbiYosys on ``sgof_iter`` with NUM_STAGES 2 and MAX_WIDTH 16.
The harness ``sgof_iter_formal_top`` holds the frame at 16 x 3 pixels, applies
reset in the first cycle and leaves every other input free under the
assumptions below. The unit takes its pass control through registers, so the
harness keeps its pass state on the start and flush one cycle late, as the
unit sees them (the registered start and flush). A pass is open from its
registered start until a registered flush or the next registered start. Its
inputs are complete once stage 0 has taken W*H + active_stages * (W+1) beats
at its port, and it has drained active_stages * 21 cycles later. 21 is the
number of cycles from the input of one stage to the input of the next: 20
from a beat at the stage port to the output beat it produces, and one in the
chain register of the head. Both properties follow one watched pixel per
pass, taken from the free input ``watch_pick_i`` in the registered start
cycle.

The input assumptions follow the interface contract and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Assumption
   * - ``pass.start``
     - never in the reset cycle, together with ``flush`` or in the cycle
       after another start, and never while an open pass has not drained
   * - ``pass.cfg``
     - changes only in a start cycle. ``active_stages`` is 1 or 2, the pass
       kind and every other field are free.
   * - ``pass.flush``
     - free, except in a start cycle
   * - ``in`` (first pass)
     - beats only while the pass is open and not drained, and not in its
       registered start cycle, W*H pixels then pads, W*H + active_stages *
       (W+1) beats at most, gaps free
   * - ``flow_in``, ``rec_in`` (later pass)
     - valid only while the pass is open and not drained, and not in its
       registered start cycle, at most W*H elements each, valid and data
       held until taken unless a start or flush comes
   * - ``flow_credit_ok``
     - free
   * - record tags
     - bit 0 of the record of the watched pixel is set, bit 0 of every other
       record of the pass clear (order proof)
   * - flow tags
     - bit 0 of u of the watched pixel's flow word is set and bit 0 of v
       clear, every other word of the pass the reverse, both at the input of
       the stage array and out of stage 0 (window proof)

8.2 Abstractions
----------------

The proofs run on a reduced model. The abstractions and what each leaves out
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Abstraction
     - Left out
   * - The flow word that a stage computes (``next_flow``) is a free value
       (Yosys cut point).
     - The Jacobi arithmetic. It is checked word for word against the
       integer model by the unit tests of section 5. Neither property depends
       on the computed values, so the cut only adds behaviours.
   * - Records are compared on bit 0 and flow words on bit 0 of u and of v,
       as tags of the watched pixel.
     - A fault that corrupts, drops or permutes the other bits of a word
       moving along the right path. Every other bit is free, so the solver
       keeps only the tag bits of the rows and records. A word taken from a
       wrong pixel, a stale word, a word of an earlier pass or a swap of u
       and v shows a wrong tag for some watched pixel. The whole words are
       compared by the SVA twins in simulation (section 8.6).
   * - The frame is 16 x 3 and equals MAX_WIDTH, and the counters of the
       checkers are 7 bits wide.
     - Odd widths, widths below MAX_WIDTH (shorter delay rings), taller
       frames and NUM_STAGES 4 and 8. These run in simulation only.
   * - The drain is counted in cycles from the point where stage 0 has all
       its beats.
     - Progress of a later pass whose pads never get credit. Such a pass
       stays open, and the cover task shows that a pass of each kind drains.
   * - ``flow_out.ready`` is tied high and reset is applied only in the first
       cycle.
     - Back-pressure from W0 and a reset in the middle of a pass.

The RAM words are mapped to registers for the solver (``memory_map``), which
is exact, not an abstraction.

8.3 Properties
--------------

Each property is a checker module bound to ``sgof_iter``, with counters and
one-expression immediate assertions for Yosys. The same property is written
as concurrent SVA in a second checker for Verilator. Every checker takes the
pass control that the head has registered. The checkers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Checker
     - Tool
     - Property
   * - ``sgof_iter_order_prop``
     - SymbiYosys
     - Every pixel of every row leaves each pass exactly once, in raster
       order.
   * - ``sgof_iter_window_prop``
     - SymbiYosys
     - Stage k sees exactly the window that stage k-1 produced in the same
       pass.
   * - ``sgof_iter_order_sva``
     - Verilator
     - the order property, on every record of the pass
   * - ``sgof_iter_window_sva``
     - Verilator
     - the window property, on every flow word of the pass

The order checker asserts that a stage emits only in an open pass and only
while active, that real beat n of a stage carries the tag of pixel n, that
pads follow the W*H real beats, and that every active stage has emitted W*H
real beats once the pass has drained. It also asserts that W0 receives one
flow word in the cycle after each real beat of the last active stage, with
that beat's flow word and not after a flush, that fewer than W*H words
precede each write, and that W*H words have been written once the pass has
drained.

The window checker counts the flow words that the upstream unit produces,
which is the gradient unit in a first pass, the R0 flow stream taken at the
port of the head in a later pass and stage k-1 for stage k. A window is
sampled in the cycle in which the stage registers it (``live_q[0]``), and its
nine values are read after edge replication. For every window whose clamped
3x3 neighbourhood holds the watched pixel, the checker asserts that the pixel
was produced earlier in the same pass and that its tags appear at that
position.

8.4 Induction
-------------

Both properties are proven by k-induction with depth 2 (``smtbmc yices``,
``mode prove``). An assertion inside a clocked block is checked one cycle
late in the SymbiYosys model, so depth 2 is a one-step induction over the
design state. The properties alone are not inductive, because the rows,
records and counters hold beats across input gaps of any length. The helper
assertions below close the induction. They are proven in the same tasks as
the properties, and the checker that holds each is named in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Helper assertions
   * - ``sgof_iter_stage_inv``, one per stage
     - Column, row and beat parity of the stage match its input beat count,
       counted out of its port register, which holds the tags of the beat
       that the count names. The delay ring pointers, the pending read, the
       last even item, the captured word, its previous high half, the read
       data and every RAM word hold the tags of the beats that the count
       names. The input register flags (emit, real, edges) match the centre
       position. A counter per pipeline step of the beats that have left it
       gives the number of the beat at each step, which must be a pixel
       exactly when its ``live_q`` bit is set. The window registers and every
       record step hold the tags of the beats they name. The valid bits clear
       one step a cycle once the pass inputs are complete.
   * - ``sgof_iter_formal_top``
     - The pass registers of the head and of every stage hold the registered
       start, flush and configuration of the harness, and the output select
       flops decode the active stage count. An open pass is a first or later
       pass with a legal stage count, and a registered start comes only
       after the last pass has drained. Stage 0 takes exactly the counted
       beats, stage k takes, through the chain register and its port
       register, every beat that stage k-1 emitted, and an inactive or closed
       stage and its chain register are empty. The chain register in front
       of each stage holds the tags of the beat that the stage counts next.
       Each stream buffer of the head holds at most the elements taken and
       not yet admitted, with the tags of the next two elements, and its
       ready is low while its skid entry is full. The later-pass head state,
       column, row and round match the elements admitted and the pads sent,
       and the head and its buffers are idle in a first pass. The drain
       counter is zero until the inputs are complete, and W0 gets no word
       once the last stage is empty.
   * - ``sgof_iter_order_prop``, ``sgof_iter_window_prop``
     - The pixels counted out of each stage, the words written and the
       windows and words produced so far match the counters of
       ``sgof_iter_stage_inv``.

The cover task ``order_cover`` shows that the assumptions leave a complete
pass reachable. It reaches a drained first pass and a drained later pass,
each with two active stages, at steps 129 and 130 of a depth of 144. Before
the port registers it reached them at steps 124 and 125 of a depth of 128.

8.5 Results
-----------

``make formal`` runs the simulations of section 8.6 and the tasks of
``sgof_iter.sby`` and ``sgof_warp_cache.sby`` (section 8.8), and ends with
``formal: N passed, M failed`` and the run time. A task counts as passed only when SymbiYosys reports PASS. FAIL,
UNKNOWN (an induction that does not close), ERROR, a time-out and a missing
status count as failed. The tasks are listed below with the run times
measured by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 18 16 30 14 22

   * - Task
     - Engine
     - Mode
     - Result
     - Run time
   * - ``order_prove``
     - smtbmc yices
     - k-induction, depth 2
     - PASS
     - 229 s
   * - ``window_prove``
     - smtbmc yices
     - k-induction, depth 2
     - PASS
     - 222 s
   * - ``order_cover``
     - smtbmc yices
     - cover, depth 144
     - PASS
     - 566 s

The run times above are those of a run of ``make formal`` on the registered
stage and head, on the 8-core build machine under a load average of 15 to 17
from layout runs. It ended with ``formal: 13 passed, 0 failed`` after
16 min 17 s (18 min 29 s of CPU time), with the read-cache tasks of section
8.8 and all eight simulations. The run times of the read-cache tasks in that
run were not kept. Before the port registers, the stage-array tasks took
74, 79 and 124 s in a run of all five tasks and eight simulations that took
5 min 28 s with ``-j 2`` (section 8.8). The port registers add a pass
register in every stage and in the head, a chain register in front of every
stage and the stream buffers of the head to the model, and the cover needs
16 more steps. The latest run of ``make formal`` was part of the ``.ci/run``
of section 5.5, where it took 699 s and ended with 13 passed; its run times
per task were not kept.

The project aims at about half an hour for ``make coverage``,
``make formal`` and ``make mutants`` together, on top of about ten minutes
for ``make lint``, ``make elab`` and ``make test``, and at the whole of CI
within two hours on a 2-core machine. Of that half hour, ``make formal``
took 16 min 17 s alone in the run above and 699 s in the ``.ci/run``, in
which the three targets took 28.0 min together. No task uses more than one
core, so a 2-core machine of similar speed would need about the same time
for ``make formal``, but no run was made on one, and the run time on an
unloaded machine was not measured.

8.6 Simulation of the properties
--------------------------------

``dv/formal/tests.txt`` runs ``tb_iter_props`` with the two SVA checkers and
the unit checkers of ``sgof_iter`` bound. Each test runs random first and
later passes with random active stage counts, gaps on every input, random
credit and flushes at random cycles, and ends with a closing start so the
last pass is counted. Records carry their pixel index. The stream buffers
of the head may take an element in the registered start cycle, and the SVA
checkers count it as the first of the pass. The tests cover
NUM_STAGES 2, 4 and 8, widths 15, 16, 17 and 251 and heights 4 to 16. A pass
that is not flushed runs to its end, so both properties are checked on every
pixel of every completed pass. The helper assertions of section 8.4 are not
run in simulation. Three more tests (``warp_cache_*``) run the warp unit
testbench on rough flow with the read-cache SVA of section 8.8 bound, and fail
unless a line replacement and a side fill both occur. The tests are not part of ``make test`` and run in ``make
formal``.

8.7 Planted faults
------------------

The faults below are deliberate test bugs. Each was applied to a copy of
``sgof_iter_stage`` outside the repository, and the proof task named in the
table was run on the copy. A fault makes the induction fail, which
``run_formal.py`` reports as a failed task.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Fault in ``sgof_iter_stage``
     - Task
     - Result
   * - ``left_b`` never set, so the west column is not replicated at the
       left edge
     - ``window_prove``
     - UNKNOWN, the left-edge assertion of ``sgof_iter_stage_inv`` fails in
       the induction step
   * - ``out_beat_q.rec`` loaded from ``rec_q[StepNext-1]``, one pipeline
       step early
     - ``order_prove``
     - UNKNOWN, the record tag assertion of ``sgof_iter_order_prop`` and the
       output record assertion of ``sgof_iter_stage_inv`` fail in the
       induction step
   * - ``emit_a`` tied high, so beats leave before their window is full
     - ``order_prove``
     - UNKNOWN, the emit and pixel flag assertions of ``sgof_iter_stage_inv``
       fail in the induction step

All three faults were run on the current stage, each on its own copy, with
SymbiYosys in prove mode at the depth of the task. Each base case passed and
each induction step failed, so each task ended UNKNOWN, which
``run_formal.py`` counts as a failure. The failing assertions were these:

* ``left_b`` never set: the left-edge assertion of ``sgof_iter_stage_inv``
  (``left_b`` against the centre column) in ``window_prove``;
* record from ``rec_q[StepNext-1]``: the record tag assertion of
  ``sgof_iter_order_prop`` and the output record assertion of
  ``sgof_iter_stage_inv`` in ``order_prove``;
* ``emit_a`` tied high: the emit and pixel flag assertions of
  ``sgof_iter_stage_inv`` (``emit_b`` and ``real_b`` against the centre row
  and index) in ``order_prove``.

A failed induction step gives no trace from reset. The faults were not run
as bounded proofs, so no trace of a property failure from reset was
produced for them. An earlier run of the property test
``props2_w16_h4_gaps`` on the three faults, on the stage before its port
registers, failed ``a_window_word``, ``a_out_raster`` and ``a_window_made``
of the SVA checkers. It was not repeated on the current stage.

8.8 Read cache of the warp unit
-------------------------------

A second proof covers the read cache rule of the warp unit in
Microarchitecture, section 5. A cache line that a queued request reads is
never overwritten. A request is queued from its push into the latency FIFO to
its retirement. The
proof runs SymbiYosys on ``sgof_warp_tag`` with MAX_WIDTH 128, which gives two
line columns and 32 sets, and with the tag parameter LAT_DEPTH set to 2. The
parameter only sizes the in-flight and reference counters and sets the room
check of the latency FIFO. Its default is the package value of 128, at which
the counters have their package widths, and the warp unit tests of section 5
pass with it. The harness ``sgof_warp_cache_formal_top`` applies reset in the
first cycle and drives every other input from free values.

The checker ``sgof_warp_cache_prop`` keeps a shadow count for every set, the
number of queued requests that read the set from the cache, from the push and
retire events, and the row those requests read. It asserts the rules below
with one-expression assertions.

* A line fill is issued for a set only while its shadow count is zero.
* The tag of a set takes a new row only if the shadow count was zero in the
  cycle before.
* A fill beat written into the cache finds no queued reader of the set, or
  only readers of the row that the fill brings.
* The requests that read a set all read one row, a request adds at most one
  reference to a set, and a retirement removes no reference that is not
  counted.

The harness replaces the rest of the unit by the models listed below. Each
model follows an interface rule of Microarchitecture, section 5.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Model
     - Left out
   * - Positions are free values with xa <= xb <= xa + 1, ya <= yb <= ya + 1
       and xb at most the last column. The width and texel size change only
       with a clear, and a level-1 row holds at most half of MAX_WIDTH
       texels. Clears come at free cycles.
     - The position arithmetic of ``sgof_warp_pos`` and the rule that a
       position is held until it is taken. The free values only add
       behaviours.
   * - The fill unit is a queue of at most two fills, written in issue order
       one beat at a time at free cycles. ``fill_room`` is free while the
       queue has space. A clear empties the queue.
     - The address pipeline, beat counts and bank addresses of
       ``sgof_warp_fill``, and more than two outstanding fills. The cache
       write is identified by the set and row of the fill entry, not by the
       bank address.
   * - The latency FIFO is a queue of two entries with the cached lines of
       each request and the number of fills ahead of it. The head retires at
       a free cycle once those fills are done. The fill number that the tag
       stage gives the request is asserted to match.
     - The banks, side slots and interpolation of ``sgof_warp_data``, and a
       FIFO deeper than two requests. Bank conflicts and output space only
       delay a retirement, so they are free.
   * - MAX_WIDTH is 128.
     - Sets with more than two line columns and the column truncation of
       other MAX_WIDTH values.

The RAM words are mapped to registers for the solver (``memory_map``).

The task ``cache_prove`` proves the rules by k-induction with depth 2
(``smtbmc yices``). The helper assertions below close the induction. They are
asserted in the harness and proven in the same task.

* The in-flight count of the tag stage equals the requests in the FIFO model,
  and its fill count equals the fills done plus the fills queued.
* The reference count of every set equals the shadow count plus a retirement
  not yet applied, and the shadow count equals the queued requests that read
  the set. A set with readers holds their row in its tag.
* The lines of a queued request and of a retirement lie in distinct sets.
* The held pixel's sets match its rows and columns and are distinct. A line
  not yet served is a hit exactly when its tag holds the row, a served line
  is no hit, a line fill that it issued holds the row in the tag, and a line
  that it found idle has no reference.
* A queued line fill holds its row in the tag of its set, no other line fill
  for that set is queued, and a request that reads the set waits for it or
  the held pixel issued it.

The task ``cache_cover`` reaches a side fill at step 4 and a line fill that
replaces a valid tag with another row at step 8.

The same rules are written as concurrent SVA in ``sgof_warp_cache_sva``,
which is bound into ``sgof_warp`` in the simulations of ``make formal``. It
matches the cache writes of ``sgof_warp_fill`` to the issued fills in order.
The tests ``warp_cache_rough_gaps``, ``warp_cache_level1_rough`` and
``warp_cache_wide_band`` run ``tb_sgof_warp`` with random flow at MAX_WIDTH
320, at levels 0 and 1, with gaps, stalls and fill latency jitter. A test
fails if it sees no replacement or no side fill.

A planted fault, applied to a copy of ``sgof_warp_tag`` outside the
repository, drops the forward of the previous push from the busy check, so a
pixel that reads a set pushed in the cycle before its lookup sees it idle. On
that copy ``cache_prove`` ends UNKNOWN and a bounded run of depth 7 fails at
step 4 on the helper assertion that an idle line has no reference. The SVA
checker, with ``sgof_warp_chk`` left out of the build, fails
``a_line_fill_unread`` in the ``warp_cache_wide_band`` settings. Neither run
is part of ``make formal``.

``make formal`` runs ``cache_prove`` and ``cache_cover`` with the tasks of
section 8.5. The results and run times below are those of a run of
``make formal`` before the port registers of the iteration stage and head.
Both tasks passed again in the later runs of section 8.5, whose run times
for them were not kept.

.. list-table::
   :header-rows: 1
   :widths: 18 16 30 14 22

   * - Task
     - Engine
     - Mode
     - Result
     - Run time
   * - ``cache_prove``
     - smtbmc yices
     - k-induction, depth 2
     - PASS
     - 182 s
   * - ``cache_cover``
     - smtbmc yices
     - cover, depth 12
     - PASS
     - 10 s

That run, with the simulation builds, the eight simulations and the five
proof tasks, took 5 min 28 s with ``-j 2`` and ended with ``formal: 13
passed, 0 failed``. The three ``sgof_iter`` tasks took 74 s, 79 s and 124 s in
that run.

9 Mutants
=========

9.1 Method
----------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults in the RTL.
They are deliberate test bugs. ``draw_mutants.py`` drew the lines once with
``shuf`` from a fixed random source, half in the control units and half in
the datapath units, and gave each line the first fault of a fixed operator
list that changes it. ``make mutants`` applies each row to its own copy of
``rtl/`` and ``dv/``, never to the product, and runs the tests of the row's
unit on the copy, stopping at the first failure. The test named in the row
runs first. A test whose model does not hold the mutated file cannot see the
fault and is left out, and every other model is built in the copy only when
its first test is reached. The Verilator runtime objects are built once and
shared by every copy. A row is killed when a test
fails on a mismatch, an assertion or the cycle watchdog of its testbench. A
build error or a wall-clock time-out is no kill. The target ends with
``mutants: N passed, M failed``.

The table follows these rules.

* It is not drawn again. A row leaves only when it no longer builds or its
  line is gone, and the reason is given in section 9.3.
* A row whose line has moved, unchanged, keeps its id and names the new
  line. ``run_mutants.py --check`` lists the rows whose text is no longer at
  their line.
* At most two rows are waived, each with its reason in the table. M09 is
  the only waived row now that M02 has left.
* A fault that changes nothing the design can reach is proved equivalent
  with eqy. The proof of row ``<id>`` is ``dv/mutants/eqy/<id>.eqy``, and
  ``make mutants`` runs it on the mutated copy. A proof that does not pass
  counts as a survivor.

9.2 Equivalent rows
-------------------

The rows proved equivalent are listed below. Each proof compares the mutated
module with the original at its default parameters, except the proof of M33,
which reads the stage at MAX_WIDTH 32 to keep its row RAMs small, because
the mutated loop does not depend on the width.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Module
     - Reason
   * - M19
     - ``sgof_seq``
     - ``flow_region`` takes a level two bits wider than LevelW. Every caller
       passes a LevelW-bit level, which the wider argument zero-extends, so
       every comparison and index sees the same value. Both sides are
       flattened and optimized alike before matching.
   * - M25
     - ``sgof_dma_err``
     - The first loop runs one turn past the last error slot. The write of
       that turn names a slot past the end of the array and is dropped.
   * - M28
     - ``sgof_dma_burst``
     - Both arms give 16 beats when exactly 16 beats remain in the row.
   * - M33
     - ``sgof_iter_stage``
     - The loop that moves the dither values along their delay steps runs
       one turn past the last step. The write of that turn names a dither
       step past the end of the array and is dropped. Both sides are
       flattened and optimized alike, and the arrays are mapped to flops
       before matching (section 9.4).

M24 holds the stage valids of the buffer-size multiplier of the sequencer
clear, so no product returns, no job gets past its descriptor check and the
test hangs. The control testbench sizes its cycle watchdog to each test, at
about four times the cycles the test takes, so ``regs_access``, the row's
test, which runs first, would end such a hang after 4,000 cycles. In the CI
run of section 5.5 ``regs_access`` was the first test to fail on M24.

9.3 Rows that left the table
----------------------------

The rows below left the table because their line is gone.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M02
     - The gradient unit takes the I1 sample from a named signal since the
       pyramid levels became Q8.8 samples, so the part-select of
       ``i1.data`` that the fault widened is gone. M02 was one of the two
       waived rows.
   * - M10
     - The warp cache redesign replaced the compare of two line columns in
       ``sgof_warp_tag`` that the fault inverted.
   * - M17
     - The DMA change to 2-byte elements and a separate fill pool rewrote
       the read-burst count in ``sgof_dma`` to count per channel, and the
       ``r_valid && r_last`` term that the fault changed is gone.
   * - M16, M20
     - The pipelined multiplier of the descriptor check replaced the
       shift-add multiplier in ``sgof_seq_mul``, and its ``done_q`` register,
       whose two clears the faults set, is gone.
   * - M34
     - The read channel of the DMA passes its elements through a skid
       buffer with a registered ready, so the unpacker no longer takes the
       ready of its consumer, and the term ``out.ready`` of the take that
       the fault changed is gone.

Three rows were then drawn with the same script to bring the table back to
30 lines, one from the control units and two from the datapath units, with
the random source named ``sungrebe-mutants-refill``. They are M31 to M33.
After M16 and M20 left, two rows were drawn from the control units with the
random source named ``sungrebe-mutants-refill-2``. They are M34 and M35.
After M34 left, one row was drawn from the DMA unit with the default random
source. It is M36, a fault in the completion pulse of the write channel.

The same change moved two rows whose text is unchanged. M22 names the new
line of the kind step in ``sgof_seq_geom``, and M24 the clear of the stage
valids of the new multiplier, which keeps the text of the old clear. M15 had
moved with the earlier change to the coarse flow inputs of the upsampler and
now names its new line. M08 names the new line of the pair address in
``sgof_pyr_stage`` after the change to its last output row.

9.4 Results
-----------

The table holds 30 rows. The latest run of the whole table was the
``make mutants`` step of the ``.ci/run`` of section 5.5, on the current RTL
and table. It took 289 s and ended with ``mutants: 30 passed, 0 failed``. A
row that is not marked equivalent or waived passes only when it is killed,
and a row marked equivalent only when its eqy proof passes. The waived row
M09 passes whether it survives or not, and it survived. The test named for
each killed row below is the one that failed first on it in that run.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Result
     - Rows
     - Rows and the test that failed first
   * - killed
     - 25
     - M01, M13 ``warp_zero_flow``; M07, M15 ``warp_translate``; M03, M12
       ``stage_w1001_random_dense``; M05 ``iter2_later_w17_streams``; M04,
       M06 ``grad_noise_w1001_burst``; M14 ``grad_flush_mid_w251``; M08, M11
       ``pyr_levels2_32x32_noise``; M22, M24, M30 ``regs_access``; M18, M27
       ``stop_mid``; M21, M23, M26, M29,
       M31, M35, M36 ``sizes_1byte``; M32 ``warp_rotate_4deg``
   * - proved equivalent
     - 4
     - M19, M25, M28, M33 (section 9.2)
   * - waived survivor
     - 1
     - M09

The earlier runs are listed below. The rows of the table changed between
them as section 9.3 gives, so not every earlier run covers the rows of the
table as it stands.

A run of the first 27 rows by ``make mutants`` in a clean clone ended with
``mutants: 27 passed, 0 failed`` after 5 min 27 s on the 8-core build
machine. The three new rows were then run alone by the same script and ended
with M31 and M32 killed and M33 proved equivalent.

The whole table was run again by ``make mutants`` with two parallel rows
under ``nice -n 15`` on the loaded build machine of section 5.5, and took
22 min 32 s. Every row gave its expected result except M15, whose line
had moved from line 115 to line 143 of ``sgof_warp_up.sv`` when the coarse
flow inputs of the upsampler were registered, so the run ended with
``mutants: 29 passed, 1 failed``. The row was moved to the new line, as
section 9.1 allows, and run alone, and it was killed by ``warp_translate``.
The waived row M09 ran the whole warp list, of which ``warp_rotate_cycles``
alone took 456 s.

After the multiplier change, M22, M24, M34 and M35 were run alone by the same
script (``--only``) and ended with ``mutants: 4 passed, 0 failed``, and M08
was run alone after the pyramid change and killed. After the DMA ports were
registered, the DMA rows M18, M21, M23, M25 to M29, M31 and M35 were run alone
by the same script and were killed or proved equivalent as listed above.

When the iteration stage and head registered their ports, the lines of M03,
M05, M12 and M33 moved, and the rows were moved with them. The four rows were
run alone by the same script (``--only``) and ended with M03 and M12 killed
by ``stage_w1001_random_dense``, M05 killed by ``iter2_later_w17_streams`` and
M33 proved equivalent, ``mutants: 4 passed, 0 failed`` over two runs. The
proof of M33 failed to partition on the registered stage, because the merged
read ports of the record steps carried different internal names on the two
sides, so it now maps the arrays of the stage to flops before matching.
M36 was run alone by the same script when it was drawn and was killed by
``sizes_1byte``. M34 was killed in the earlier runs, before its line was
gone, and is no longer counted.

The ``.ci/run`` above then ran every row of the table again, so no row
rests on these partial runs alone.

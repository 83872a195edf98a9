.. =============================================================================
.. algorithm.rst : bit-exact algorithm and error budget
.. =============================================================================

=========================
Sungrebe-OF Algorithm
=========================

1 Overview
==========

Sungrebe-OF estimates the motion from a previous frame I1 to a new frame I2 by
coarse-to-fine Horn-Schunck with warping. Every operation below is defined on
integers, so the result of a job is fully determined by its descriptor, the
frames and the PYR_LEVELS build parameter. It does not depend on NUM_STAGES,
MAX_WIDTH, memory latency or bus back-pressure.

The gradient and averaging operators follow B. K. P. Horn and B. G. Schunck,
"Determining Optical Flow" (1981), sections 7 and 8, as restated in
"Systolic Array Based Architecture for Optical Flow Computation", section 2.
The iteration-invariant terms are formed once per pixel per level, as that
paper's processor does.

Notation used in this document is listed below.

========================  =====================================================
Symbol                    Meaning
========================  =====================================================
``a >> k``                arithmetic shift right (floor division by 2^k)
``rnd(a, k)``             ``(a + 2^(k-1)) >> k``, round half up, for k > 0
``sat(a, n)``             clamp a to the signed n-bit range
``clamp(a, lo, hi)``      min(max(a, lo), hi)
``W, H``                  width and height of the current level
========================  =====================================================

2 Pyramid
=========

Every sample that the engine reads from a pyramid level is an unsigned 16-bit
value with 8 fractional bits (Q8.8). Level 0 is the 8-bit frame, read as
``L0(x, y) = 256 * frame(x, y)``. Levels 1 and up are stored in Q8.8 in memory
(interface datasheet, section 5.1). Level l+1 has width ``ceil(W/2)`` and
height ``ceil(H/2)`` of level l. Its pixel (x, y) is

.. code-block:: text

   k = (1, 4, 6, 4, 1)
   S = sum over i, j in 0..4 of k[i] * k[j] * L(clamp(2x+i-2, 0, W-1), clamp(2y+j-2, 0, H-1))
   out = (S + 128) >> 8

where L is level l in Q8.8. The weights sum to 256, so ``out`` never exceeds
the largest input sample and needs no saturation. Level 1 is exact, because
its inputs are multiples of 256. A job builds levels 1 to PYR_LEVELS-1 of the
new frame only. Levels of the previous frame were built by the job before, or
by a pyramid-only job.

3 Level processing
==================

Levels are processed from PYR_LEVELS-1 down to 0. At level l, I1 is level l of
the previous frame and I2 is level l of the new frame. The iteration count of
level l is ``n(l)``, 1 to 64, from the descriptor.

3.1 Initial flow
----------------

Flow values are signed 16-bit with 7 fractional bits (Q8.7), one LSB being
1/128 pixel. At the coarsest level the initial flow w is zero. At a finer level
with coarse flow c of size (Wc, Hc), where ``Wc = ceil(W/2)``:

.. code-block:: text

   x0 = x >> 1        x1 = min(x0 + (x & 1), Wc - 1)
   y0 = y >> 1        y1 = min(y0 + (y & 1), Hc - 1)
   S  = c(x0,y0) + c(x1,y0) + c(x0,y1) + c(x1,y1)        (per component)
   w  = sat(rnd(S, 1), 16)

This is the bilinear upsample on the same grid, doubled.

3.2 Warped image
----------------

For each pixel (x, y) of the level, with w = (wu, wv) and I2 the level in
Q8.8:

.. code-block:: text

   X  = x * 128 + wu          Y  = y * 128 + wv          (signed)
   ix = X >> 7                iy = Y >> 7
   fx = X & 127               fy = Y & 127
   xa = clamp(ix, 0, W-1)     xb = clamp(ix + 1, 0, W-1)
   ya = clamp(iy, 0, H-1)     yb = clamp(iy + 1, 0, H-1)
   P  = (128-fx)(128-fy) I2(xa,ya) + fx(128-fy) I2(xb,ya)
      + (128-fx) fy I2(xa,yb)      + fx fy I2(xb,yb)
   J  = (P + 8192) >> 14

J is the warped sample I2w in unsigned Q8.8 (0 to 65535). Each weight is at
most 16384 and fits 15 unsigned bits, so each term is one 15x16 product.

3.3 Gradients
-------------

Let ``A(x,y) = I1(x,y)`` in Q8.8 and ``B(x,y) = J(x,y)``, with any coordinate
past the right or bottom edge replaced by W-1 or H-1. With
``x' = min(x+1, W-1)`` and ``y' = min(y+1, H-1)``:

.. code-block:: text

   Gx = A(x',y) - A(x,y) + A(x',y') - A(x,y') + B(x',y) - B(x,y) + B(x',y') - B(x,y')
   Gy = A(x,y') - A(x,y) + A(x',y') - A(x',y) + B(x,y') - B(x,y) + B(x',y') - B(x',y)
   Gt = B(x,y) - A(x,y) + B(x',y) - A(x',y) + B(x,y') - A(x,y') + B(x',y') - A(x',y')
   Ex = sat(rnd(Gx, 6), 13)     Ey = sat(rnd(Gy, 6), 13)     Et = sat(rnd(Gt, 6), 13)

Gx, Gy and Gt are exact in 19 signed bits (at most 4 * 65535). Ex, Ey and Et
are the Horn-Schunck averages of four first differences, scaled by 16
(4 fractional bits), in 13 signed bits at every level. Only a positive sum of
262,112 or more saturates, to 4095.

3.4 Invariant terms
-------------------

The constant term and the reciprocal are formed once per pixel per level.

.. code-block:: text

   C = sat(rnd(128 * Et - Ex * wu - Ey * wv, 6), 23)      (5 fractional bits)
   D = ALPHA2 + Ex^2 + Ey^2                               (26 bits, D >= 1)

ALPHA2 is in units of Ex^2, that is 1/256 grey level squared. A written zero
is stored as one.

The reciprocal of D is held as a 5-bit exponent e and a 10-bit mantissa m,
meaning ``1/D ~ (1024 + m) * 2^-(e + 11)``. It is computed by a table and one
Newton step:

.. code-block:: text

   e  = index of the most significant one of D              (0..25)
   N  = D << (25 - e)                                       (26 bits, bit 25 set)
   i  = N[24:19]                                            (table index)
   q  = N[25:10]                                            (1.15 mantissa)
   y0 = T[i],  T[i] = floor(2^19 / (129 + 2i) + 1/2)        (0.12, 2056..4064)
   p  = q * y0                                              (scale 2^27)
   d  = (2^28 - p) >> 11                                    (scale 2^16)
   y1 = y0 * d                                              (scale 2^28)
   s  = clamp((y1 + 2^16) >> 17, 1024, 2047)
   m  = s - 1024

The 64-bit invariant record packs the four terms, with bit 0 the least
significant bit of Ex. Its fields are listed below.

=========  ======  ============================================
Bits       Field   Format
=========  ======  ============================================
12:0       Ex      signed, 4 fractional bits
25:13      Ey      signed, 4 fractional bits
48:26      C       signed, 5 fractional bits
58:49      m       reciprocal mantissa
63:59      e       reciprocal exponent
=========  ======  ============================================

3.5 Jacobi iteration
--------------------

The total flow u is initialized to w. Iteration k (1 to n(l)) computes every
pixel from the flow of iteration k-1. Neighbours outside the level are replaced
by the nearest pixel inside it (edge replication).

.. code-block:: text

   Au = 2 (uN + uS + uW + uE) + (uNW + uNE + uSW + uSE)          (20 bits)
   Ug = rnd(Au * 87381, 16)                  (ubar, 11 fractional bits)
   ub = sat(rnd(Ug, 4), 16)                  (ubar, Q8.7)
   (Av, Vg, vb likewise for v)

   Nr = Ex * ub + Ey * vb + 64 * C                               (2^-11 grey)
   t  = sat(Nr * (1024 + m) * 2^(4 - e), 32)                     (2^-18 / grey)
        where for e > 4 the shift is rnd(., e - 4)
   cu = sat(rnd(Ex * t, 11), 20)                                 (2^-11 px)
   cv = sat(rnd(Ey * t, 11), 20)
   Ug' = Ug - cu
   Vg' = Vg - cv
   u'  = sat((Ug' + d(x, y, k)) >> 4, 16)
   v'  = sat((Vg' + d(x, y, k)) >> 4, 16)

The constant 87381 is ``round(2^20 / 12)``, so Ug is the Horn-Schunck
neighbour average (1/6 on edges, 1/12 on corners) with four guard bits.

The last step rounds the 11-fractional-bit result to Q8.7 with an ordered
dither instead of a fixed half. The dither is taken from the 4x4 Bayer matrix,
indexed by the pixel and the iteration:

.. code-block:: text

   Bayer = ((0, 8, 2, 10), (12, 4, 14, 6), (3, 11, 1, 9), (15, 7, 13, 5))
   d(x, y, k) = Bayer[(y + k) & 3][(x + (k >> 2)) & 3]

A fixed half would drop every update smaller than half an LSB, so a smooth
flow field with a second difference of one LSB would never move. Over any 16
consecutive iterations a pixel sees every threshold once, so small updates
accumulate close to their exact rate, and the result remains independent of
how the iterations are split into passes. The rounding is not exactly
unbiased, because a pixel's threshold is correlated with its earlier
rounding. On the smooth field above the model self-check of ``make test``
measures a move of 18.8 LSB at the centre in 64 iterations, where exact
arithmetic gives 21.3.

3.6 Level result
----------------

The flow after n(l) iterations is the level result. It is the coarse flow of
level l-1, and at level 0 it is the job's output.

4 Error budget
==============

4.1 Widths
----------

The widths above follow from the ranges listed below. Each narrowing either is
exact over the full input range or rounds and saturates.

==============  =====================  ========================================
Quantity        Width                  Range and reason
==============  =====================  ========================================
Pyramid level   16 unsigned, 8 frac    Section 4.2. Level 0 is the 8-bit frame.
J (I2w)         16 unsigned, 8 frac    Same format as the levels, so the warp
                                       adds one rounding of 2^-9 grey at most.
Gx, Gy, Gt      19 signed, 8 frac      Exact: eight Q8.8 terms, at most
                                       4 * 65535.
Ex, Ey, Et      13 signed, 4 frac      Rounded from Gx, Gy, Gt by 6 bits and
                                       saturated (section 4.3).
C               23 signed, 5 frac      Covers 128*Et - Ex*wu - Ey*wv at full
                                       flow range (+-130815 grey) without
                                       saturation.
D               26 unsigned            ALPHA2 < 2^24 plus two squares < 2^24.
Reciprocal      10 + 5 bits            11 significant bits, relative error
                                       below 2^-10.
Ug, Vg          20 signed, 11 frac     Average of 16-bit values, plus four
                                       guard bits.
Nr              32 signed, 11 frac     Two 29-bit products plus 64*C.
t               32 signed, 18 frac     Saturates only where Ex*t exceeds the
                                       flow range for every nonzero Ex.
cu, cv          20 signed, 11 frac     Saturates only where u' saturates.
u, v            16 signed, 7 frac      Storage format.
==============  =====================  ========================================

4.2 Pyramid storage
-------------------

With 8-bit pyramid levels the maximum endpoint error against float64 was 0.56
to 1.08 px on the four fixed scenes, against a 0.25 px limit, while the mean
was 0.009 px. The pixels over the limit lay within 8 px of the frame border.
There the warp samples clamped texels, the brightness constraint is poorly
conditioned, and the rounding of a level by up to half a grey level moves the
coarse flow by several tenths of a pixel, which the finer levels then inherit.

The level format was chosen by running the model on the fixed scenes with the
levels stored in Q8.F for F from 4 to 8, each with two gradient paths: the
samples rounded to Q8.2 before the difference sums, or the differences formed
on the full samples and rounded once after the sum (section 3.3). Rounding
the samples first left a maximum of 0.18 to 0.59 px, because it restores most
of the storage error. Rounding after the sum met the limit from F = 6 and left
a maximum under 0.15 px at F = 8, where the sample is exactly 16 bits and
level 1 is exact. Q8.8 was chosen, and level 0 and J take the same format so
that the warp and gradient datapaths are the same at every level.

4.3 Gradient format at every level
----------------------------------

Exact gradients of Q8.F samples need 11+F bits, 19 at F = 8. Kept whole, they
would grow the invariant record past 64 bits, make ``Ex * ub`` wider than one
16x16 multiply, and change the meaning of ALPHA2 with the level. Ex, Ey and Et
are therefore rounded to the 13-bit format with 4 fractional bits that 8-bit
samples gave. At level 0 the rounding drops only the fraction of J, and the
record, the multiplies and the units of ALPHA2 are the same at every level.

4.4 Measured accuracy
---------------------

The accuracy of the integer model against a float64 model of the same
algorithm is measured by ``make test`` (``model_accuracy``) on the scene set
of the verification plan. The float64 model builds its own pyramid from the
frames without rounding, so the figures include the storage of the levels.

The figures below were measured by ``make test`` (``model_accuracy``) at
1280x800 with three levels, 16 iterations per level and ALPHA2 25600, over
every level-0 pixel. Mean and max are the endpoint error of the integer model
against float64, the floor is that of the float64 model with only the flow
rounded to Q8.7 and the levels stored in Q8.8 (the quantization-only floor
of the verification plan, section 2.2), and truth is the mean endpoint error
of the integer model against the true motion. All figures are in pixels. The
targets, mean 0.03 and max 0.25, apply to the fixed set.

=================  =========  ======  ======  ==========  =========  ======
Scene              Fixed set  Mean    Max     Floor mean  Floor max  Truth
=================  =========  ======  ======  ==========  =========  ======
acc_translate      yes        0.0049  0.0633  0.0038      0.0814     0.1059
acc_rotate         yes        0.0049  0.0901  0.0039      0.1113     0.0950
acc_zoom           yes        0.0049  0.1416  0.0039      0.0945     0.0998
acc_mixed          yes        0.0050  0.0773  0.0040      0.0623     0.0990
perf_translate     no         0.0050  0.1173  0.0038      0.3589     0.1090
big_rotate_1deg    no         0.0109  1.4682  0.0073      0.6915     2.6928
big_zoom_1p02      no         0.0112  1.0195  0.0073      0.5262     4.1834
big_translate_8px  no         0.0121  1.7021  0.0082      1.4018     1.4987
perf_rotate_4deg   no         0.0193  2.5983  0.0118      0.8390     28.167
=================  =========  ======  ======  ==========  =========  ======

Every scene of the fixed set meets both targets, with a largest maximum of
0.142 px on ``acc_zoom``, where the 8-bit levels gave 0.56 to 1.08 px
(section 4.2). The maximum target is met on these four scenes, not on every
texture: see the end of this section. The floor is not a lower bound pixel by pixel: it rounds the
flow half up after every iteration, where the engine dithers, and its maximum
lies above the model's on ``acc_translate``, ``acc_rotate`` and
``perf_translate``. ``perf_translate`` (1.7 px of motion) also meets both
targets. The four larger motions miss the maximum target with 1.0 to 2.6 px,
while their means stay at 0.011 to 0.019 px. Their motion, up to 8 px
(``big_translate_8px``), about 13 px (``big_rotate_1deg``), about 15 px
(``big_zoom_1p02``) and about 50 px (``perf_rotate_4deg``) at the corners,
lies beyond the range that three levels track. The integer model is far from
the true motion there (Truth, mean 1.5 to 28 px) while it stays within a mean
of 0.011 to 0.019 px of the float64 solution. The error of the float64
solution against the true motion is not in the table, but it can differ from
Truth by no more than the Mean column, so the float64 solution itself is
about as far from the true motion, and the integer model follows a poorly
conditioned solution.

The same four motions were run on twelve other textures by ``make perf``
(``accuracy_textures``, which runs ``dv/model/accuracy.py --textures 12``),
with the texture and noise seeds ``texture-sN`` and ``noise-sN`` for N from 0
to 11 and every other setting of the fixed set. The mean stays between 0.0048
and 0.0051 px in all 48 scenes. The maximum passes 0.25 px in 8 of them:

===============  ======  ==========  =========
Motion           Seed N  Max         Floor max
===============  ======  ==========  =========
acc_translate    5       0.3442      0.2957
acc_translate    6       0.2823      0.3372
acc_translate    10      0.4826      0.3058
acc_translate    11      0.2887      0.1328
acc_rotate       0       0.2510      0.1654
acc_rotate       1       0.6431      0.6275
acc_mixed        4       0.2991      0.1384
acc_mixed        7       0.2641      0.1824
===============  ======  ==========  =========

``acc_zoom`` stays under the limit with every seed (largest maximum
0.1864 px). Every pixel over the limit lies within 8 px of the frame border:
the largest maximum with an 8 px border left out is 0.0405 px. At the border
the brightness constraint is poorly conditioned, and the float64 solution
itself is 5.7 to 18.6 px from the true motion at its worst pixel in these
scenes. The quantization floor alone passes 0.25 px in five of the 48 scenes
(the four marked above with a floor over 0.25 px, and ``acc_mixed`` with
seed 9 at 0.2619 px), so rounding the flow to the 7 fraction bits that the
requirements fix is enough to miss the maximum at such pixels. The miss is
listed among the known issues of the README. The targets and the fixed set
are unchanged.

The motion range was measured with the model by ``make perf``
(``motion_range``, which runs ``dv/model/accuracy.py --motion-range``). It runs the
``acc_translate`` texture at 1280x800 with three levels, 16 iterations and
ALPHA2 25600, translated by (t, 0) for t from 0.5 to 12 px in steps of
0.5 px, and counts a translation as tracked while the mean endpoint error of
the integer model against the true motion is below 0.25 px. The integer
model tracks translations up to 6.5 px along x: the mean error stays between
0.070 and 0.176 px up to 6.5 px, and is 0.273 px at 7 px, 0.605 px at 7.5 px
and 1.499 px at 8 px. The float64 model gives the same means within
0.001 px, so the limit is the capture range of the algorithm (6.5 px is
about 1.6 px at the coarsest of three levels), not its integer arithmetic.

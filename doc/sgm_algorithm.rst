.. =============================================================================
.. sgm_algorithm.rst : stereo engine algorithm and number formats
.. =============================================================================

==========================================
Sungrebe-OF Stereo Engine Algorithm
==========================================

The stereo engine computes a disparity map from a rectified pair of 8-bit
frames by semi-global matching over four paths. Every step below is exact
integer arithmetic, so the RTL and the bit-exact model give the same output
word for every pixel. W and H are the frame width and height, NDISP the
disparity count of the job (a multiple of 16 from 32 to MAX_DISP), P1 and P2
the path penalties, and disparities run from 0 to NDISP-1.

1 Census transform
==================

Each frame gets a 7x7 census transform. The sample at a position outside the
frame is the sample at the nearest position inside it, so column ``x`` reads
column ``min(max(x, 0), W-1)`` and row ``y`` reads row ``min(max(y, 0), H-1)``.
The 49 positions of the window around pixel (x, y) are numbered in raster
order, ``n = 7 (dy + 3) + (dx + 3)`` for dy and dx from -3 to 3. The centre,
n = 24, is left out, so neighbour n goes to bit ``k = n`` for n < 24 and
``k = n - 1`` for n > 24. Bit k of the 48-bit descriptor is one when that
neighbour is strictly smaller than the centre sample.

2 Matching cost
===============

The cost of disparity d at left pixel (x, y) is the Hamming distance between
the left descriptor at (x, y) and the right descriptor at (x - d, y), 0 to 48.
Where ``x - d < 0`` the cost is 48.

3 Path aggregation
==================

Four paths are aggregated in one raster pass. Path r of pixel p comes from the
neighbour q listed below.

==========  ============  ==============================
Path        Neighbour q   q is outside the frame when
==========  ============  ==============================
left        (x-1, y)      x = 0
top-left    (x-1, y-1)    x = 0 or y = 0
top         (x, y-1)      y = 0
top-right   (x+1, y-1)    x = W-1 or y = 0
==========  ============  ==============================

Where q is outside the frame, ``L_r(p, d) = C(p, d)``. Otherwise, with
``M = min over k of L_r(q, k)`` for k from 0 to NDISP-1,

::

    t0 = L_r(q, d)
    t1 = min(L_r(q, d-1) + P1, 255)      only for d > 0
    t2 = min(L_r(q, d+1) + P1, 255)      only for d < NDISP-1
    t3 = min(M + P2, 255)
    L_r(p, d) = C(p, d) + min(t0, t1, t2, t3) - M

where a term that does not exist is left out of the minimum. The penalties
satisfy ``1 <= P1 <= P2 <= 127``. Every L lies in 0 to ``48 + P2``, at most
175, so it is exact in 8 bits. The sums ``L + P1`` and ``M + P2`` reach 302.
The engine forms them without saturation, in 9 bits or wider, and the model
saturates them at 255 as written. Both give the same L, because the minimum
never exceeds t0, which is at most 175.

The sum of the four paths, ``S(p, d) = L_left + L_top-left + L_top +
L_top-right``, lies in 0 to 700 and is held in 10 bits.

4 Disparity selection
=====================

4.1 Left disparity
------------------

The left disparity d* of pixel (x, y) is the smallest d with the least
``S(x, y, d)``. Where ``0 < d* < NDISP-1``, the sums at d*-1, d* and d*+1 are
called a, b and c, and the parabola through them gives a subpixel offset,
rounded to 1/16 px:

::

    den = a + c - 2 b
    num = a - c
    q   = floor(16 |num| / den)
    off = sign(num) * floor((q + 1) / 2)

Because d* is the smallest minimizer, ``a > b`` and ``c >= b``, so den is at
least one and ``|num| <= den``. q therefore lies in 0 to 16 and off in -8 to
+8, which is the offset ``num / (2 den)`` in sixteenths rounded half away from
zero. The engine has no branch for a zero denominator. At ``d* = 0`` and
``d* = NDISP-1`` the offset is zero.

4.2 Right disparity
-------------------

The right disparity of right pixel x' in row y is the smallest d with the least
``S(x' + d, y, d)``, taken over the d from 0 to NDISP-1 with ``x' + d <= W-1``.
It has no subpixel offset.

4.3 Validity and output word
----------------------------

A pixel is invalid when ``d* > x``, or when the left-right check is enabled
and ``|d* - dR(x - d*)| > LR_MAX``, with LR_MAX from 0 to 3. The output word
of a valid pixel is ``16 d* + off``, an unsigned 16-bit value in 1/16 px, and
an invalid pixel gets 0xFFFF. The left-right check reads dR at ``x - d*``,
which lies inside the row whenever ``d* <= x``.

5 Quality measures
==================

The quality targets are measured on the fixed synthetic scenes of the
verification plan against their ground truth. A pixel counts when its ground
truth is not occluded. Three figures are taken over the counted pixels: the
share marked valid, the share of valid pixels whose disparity
``word / 16`` is more than 1 px from the ground truth, and the mean absolute
error of the valid pixels in pixels.

.. =============================================================================
.. design_review.rst : findings of the design reviews and their cover
.. =============================================================================

=============================
Sungrebe-OF Design Review
=============================

1 Findings
==========

The architecture was reviewed before design work by reviewers who had no part
in it, from the requirements and the plan alone. They worked concrete cases
through it and reported only faults they could show. A second review of the
plan added four cases (SR-1 to SR-4). The findings, their fixes and the
test or run that covers each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - DR-1
     - A 4-degree rotation at 1280x800 needs six I2 rows per 64-pixel line.
       With four row slots the cache thrashes, giving about 7.8 M cycles and
       14.2 bytes per pixel at 8 iterations.
     - high
     - Eight row slots, one 256x128 bank each, as now specified.
     - ``make perf``: ``perf_rotate_4deg``; ``make test``:
       ``warp_rotate_cycles``
   * - DR-2
     - Rounding the flow to 7 fractional bits alone gives 0.49 px maximum
       error at 1 degree of rotation, where the motion exceeds the capture
       range of three levels.
     - high
     - The accuracy scene set is fixed before any RTL result, with motion
       within about 4 px at level 0. Larger motions are run and listed. No
       target changes.
     - ``make test``: ``model_accuracy`` on the fixed set, larger motions
       listed; the maximum target is missed (known issue)
   * - DR-3
     - An abort followed by a push during the drain lost the pushed job. A
       bus error with jobs queued could let a later push run on a pyramid
       that was never built.
     - high
     - The queue is emptied in the cycle the failure is latched, and pushes
       are refused with PSLVERR until software clears the hold.
     - ``make test``: ``abort_push_in_drain``,
       ``abort_push_in_latch_cycle``, ``bus_error_*``
   * - DR-4
     - A done job followed at once by an invalid one overwrote the done
       record.
     - medium
     - A five-entry completion FIFO, and a job starts only while it has room.
     - ``make test``: ``back_to_back_done_invalid``, ``abort_at_completion``,
       ``cpl_fifo_full``
   * - DR-5
     - A single-port RAM holding two rows of one column needs two accesses
       per pixel. Column-pair words fall one access behind per row at width
       1001.
     - medium
     - Words of two stream-consecutive pixels, one write every two beats and
       reads on the other beats, with a one-beat prefetch.
     - ``make test``: stage and gradient unit tests at widths 1001, 501,
       251 and 17, back-to-back and with bubbles
   * - DR-6
     - A 10-byte invariant record would still fit the traffic budget, and an
       integer I2w raises the mean error from 0.007 to 0.025 px.
     - medium
     - A 64-bit record with 13, 13, 23 and 15-bit fields, and I2w with 2
       fractional bits.
     - ``make test``: model self-checks and the accuracy check
   * - DR-7
     - A buffer ending exactly at 2^32 has a window end of zero in 32 bits,
       so its first burst fails the window check.
     - low
     - Window ends in 33 bits.
     - ``make test``: ``top_of_memory`` (DMA unit),
       ``buffer_ends_at_4g_*`` (top level)
   * - DR-8
     - At a 16-pixel level eight outstanding bursts cover 64 pixels against a
       round trip of about 108 cycles, about 0.6 pixel per clock.
     - low
     - The rate for rows under 256 bytes is stated. The cost is under 1,000
       cycles per job.
     - ``make test``: ``cycles_64x64_three_levels`` reports the count; no
       pass limit is checked yet
   * - SR-1
     - With rounding half up after every stage, a smooth flow with a second
       difference of one LSB in a flat region never moves, while float64
       moves it by 0.17 px over 64 iterations.
     - high
     - Every stage rounds its 11-fractional-bit result to 7 bits with an
       ordered dither that changes with the pixel and the iteration, so small
       updates accumulate on average and the result stays independent of
       NUM_STAGES.
     - ``make test``: ``model_self_check`` (smooth-flow case); stage unit
       tests of the same case
   * - SR-2
     - A failure clear written during the drain let a new job be accepted,
       which the old job's later error or ABORTED result then discarded.
     - high
     - A clear written while the failed job is active takes effect after its
       completion record is written. The queue is emptied once, when the
       failure is latched.
     - ``make test``: ``abort_clear_in_drain``
   * - SR-3
     - An abort accepted between jobs either discarded a queued job or had no
       effect, depending on which rule was read.
     - medium
     - An abort with no active job is ignored. A job is active from its start
       cycle up to its completion cycle, which it excludes.
     - ``make test``: ``abort_idle``, ``abort_at_completion``
   * - SR-4
     - A float64 reference that starts from the rounded 8-bit pyramid cannot
       see the error of that rounding.
     - medium
     - The float64 model builds its pyramid from the frames without
       rounding, so the accuracy check includes the pyramid storage. That
       storage is what misses the maximum target at the frame border, and
       fractional bits in the stored pyramid levels are not built.
     - ``make test``: ``model_accuracy``, which misses the maximum target
       (known issue)

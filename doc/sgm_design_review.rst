.. =============================================================================
.. sgm_design_review.rst : findings of the stereo engine review and their cover
.. =============================================================================

==========================================
Sungrebe-OF Stereo Engine Design Review
==========================================

1 Findings
==========

The stereo architecture was reviewed before design work, from the
requirements and the plan alone, by working ordinary operation, limits,
errors, mode changes and the budgets through concrete cases. Only faults that
a case could show were kept (SR-1 to SR-5). Faults found later in the design
by simulation are listed with them, from SR-6 on. The findings, their fixes
and the test or run that covers each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - SR-1
     - The plan proved its invariants at MAX_WIDTH 16 with NDISP 32. A width
       below NDISP is an invalid descriptor, so every job of that build ends
       invalid with no traffic and both properties hold vacuously. It also
       named the wrong reader of the path RAMs.
     - high
     - A formal-only build below the product range with RAM contents
       replaced by tags, k-induction with its depth stated, covers that a job
       ends and crosses a row-pair transition, and each property stated per
       reader (row A reads the path RAMs, row B the skew buffer).
     - ``make formal``: the stereo tasks and covers, and the planted faults
       of the verification plan, section 7
   * - SR-2
     - With a read-ahead of one word and B's write delay of 14 clocks, clean
       at NDISP 32, 64 and 128, a read and a write fall in one clock on a
       path RAM at NDISP 48 (2 of every 6 clocks), 80, 96 and 112, so words
       are lost and disparities are silently wrong. The skew buffers and the
       left path have the same arithmetic.
     - high
     - B's words wait in a staging buffer of up to 2G-1 words per RAM and
       are written only in clocks without a read. The same holds for the
       skew buffers. Every single-port port of the aggregator asserts that a
       read and a write never meet.
     - ``make test``: ``sgm_ndisp_32`` to ``sgm_ndisp_128`` at the top level
       and ``agg_ndisp32`` to ``agg_ndisp128`` at the aggregator, matched word
       for word with the model, with the checker of the RAM ports bound
   * - SR-3
     - P1 = P2 = 127 on the left path at d = 10 near the left edge. L is 48,
       96 and 144 at x = 0, 1 and 2 with M = 0, and at x = 3 the exact value
       is 175. With 8-bit operands 271 wraps to 15, L becomes 63, and the
       error runs along the path.
     - medium
     - The operands of the four-way minimum are formed without saturation,
       in 9 bits or wider, which the algorithm document states. Saturation at
       255 would give the same result.
     - ``make test``: ``sgm_max_cost_p127``, ``agg_p127_ndisp48`` and
       ``agg_p127_ndisp112`` (each fails unless operands pass 255), and the
       model self-check of the worked case
   * - SR-4
     - Jobs 2 to 5 are queued when job 1 gets one SLVERR on an R beat. The
       flow engine's rule discards all four and waits for a clear, losing
       about 68 ms of depth on a transient error, although no stereo job
       reads another job's output.
     - medium
     - Invalid, bus-error and window-error jobs write their record and the
       queue goes on with no hold. An abort ends the active job and empties
       the queue, and the datasheet gives the outcome of a push that meets
       an abort.
     - ``make test``: ``sgm_error_left_slverr_queued`` and the other R and
       B error tests with three jobs queued, each later job matched with the
       model; ``sgm_abort_queued``, ``sgm_abort_push``, ``sgm_errors`` and
       ``sgm_abort_with_push``
   * - SR-5
     - d* is the smallest minimizer, so S(d*-1) > S(d*) and the parabola
       denominator is at least one. A rule for a zero denominator could never
       be reached and would be dead logic or a coverage exclusion.
     - low
     - The rule is dropped, and the algorithm document gives the reason.
     - ``make test``: ``sel_den_one`` (fails unless pixels with a
       denominator of one are reached)
   * - SR-6
     - A 96x10 job at NDISP 32 on an idle engine, with CTRL.ABORT written in
       the cycle in which the DMA unit takes the last of the four channel
       commands (six cycles after the start). The sequencer cancelled the
       datapath start but still loaded the new datapath configuration, so
       the configuration changed in a cycle with no start, which its checker
       forbids.
     - medium
     - A failure holds the configuration as well as cancelling the start, so
       the configuration changes only with the start.
     - ``make test``: ``sgm_abort_issue`` (an abort in each cycle from three
       to twelve cycles after the start, with the checkers on, then a job
       matched with the model)

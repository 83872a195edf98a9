.. =============================================================================
.. design_review.rst : findings of the design reviews and their cover
.. =============================================================================

=============================
Sungrebe-OF Design Review
=============================

1 Findings
==========

The architecture was reviewed before design work, from the requirements and
the plan alone, by working concrete cases through it, and only faults that a
case could show were kept. A second review of the
plan added four cases (SR-1 to SR-4). The change of the pyramid storage
format and of the read cache was reviewed the same way (PF-1 to PF-5), and
faults found while closing and laying out the design are listed with them
(CL-1 to CL-19). The findings, their fixes and the test or run that covers each are
listed below.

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
     - Eight row slots, one 256x128 bank each. The cache of PF-3 (16 rows in
       four banks) later replaced them.
     - ``make perf``: ``perf_rotate_4deg``; ``make test``:
       ``warp_rotate_cycles``; see also PF-3
   * - DR-2
     - Rounding the flow to 7 fractional bits alone gives 0.49 px maximum
       error at 1 degree of rotation, where the motion exceeds the capture
       range of three levels.
     - high
     - The accuracy scene set is fixed before any RTL result, with motion
       within about 4 px at level 0. Larger motions are run and listed. No
       target changes.
     - ``make test``: ``model_accuracy`` on the fixed set, larger motions
       listed; the maximum target is met since PF-1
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
     - ``make test``: ``cycles_64x64_three_levels`` checks the count
       against the bound of the datasheet, section 7.1; it measures 19,845
       cycles against 20,540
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
       rounding, so the accuracy check includes the pyramid storage, and the
       fraction bits of the stored levels are chosen on that comparison
       (PF-1).
     - ``make test``: ``model_accuracy``
   * - PF-1
     - With 8-bit pyramid levels the maximum endpoint error against float64
       was 0.56 to 1.08 px on the four fixed scenes, against 0.25 px. The
       pixels over the limit lie within 8 px of the frame border, where the
       warp samples clamped texels and the rounding of a level by up to half
       a grey level moves the coarse flow by tenths of a pixel.
     - high
     - Levels 1 and up are stored as 16-bit Q8.8 samples, and the warp and
       gradients work on Q8.8 samples at every level (algorithm, sections 2
       to 4). The maximum is now 0.063 to 0.142 px.
     - ``make test``: ``model_accuracy``, ``acc_*_320x200`` (endpoint error
       of the engine's own flow); ``make perf``: ``perf_acc_*``
   * - PF-2
     - Exact gradients of Q8.F samples need 11+F bits. They would grow the
       invariant record past 64 bits, make ``Ex * ub`` wider than one 16x16
       multiply above F = 5, and change the meaning of ALPHA2 with the
       level.
     - medium
     - Ex, Ey and Et are rounded from the exact 19-bit sums to the 13-bit
       format with 4 fractional bits at every level, so the record, the
       multiplies and ALPHA2 are unchanged.
     - ``make test``: ``model_self_check`` (rounding and saturation),
       gradient unit saturation tests, top-level tests at PYR_LEVELS 1 to 4
       word for word
   * - PF-3
     - On the 4-degree rotation the engine took 8.04 M cycles against
       6.5 M. Rough coarse flow puts samples of one 64-pixel span on up to
       28 rows. A miss on a set that a queued request still reads waited for
       the latency FIFO to drain and then for its own fill, so 78% of the
       level-0 warp cycles were stalls on busy sets.
     - high
     - Such a miss is served by a side fill of the words the pixel needs
       into the side slot of its own FIFO entry, with 32 fills outstanding
       on their own DMA pool, and the row slots grow from 8 to 16. The
       scene now takes 3.83 M cycles.
     - ``make perf``: ``perf_rotate_4deg``, ``perf_noise_pair``,
       ``warp_flow_perf_*``; ``make test``: ``warp_rough_cycles``,
       ``warp_rough_wide_cycles``
   * - PF-4
     - Line fills and channel reads shared eight read slots, so read
       channel 1 fell to about 0.9 element per clock beside 4-beat fills.
     - medium
     - Fills have their own pool of 32 bursts, and channel reads keep
       their eight.
     - ``make test``: ``all_with_fill``, ``fill_outstanding``,
       ``first_pass_flood`` (DMA unit)
   * - PF-5
     - A float64 reference fed the stored levels cannot measure the cost
       of their storage, so the fraction bits could not be chosen.
     - medium
     - The float64 model builds its own pyramid from the two level-0 frames
       without rounding (as SR-4).
     - ``make test``: ``model_accuracy``
   * - CL-1
     - The platform's RAM macros drive X on an idle cycle and the old word
       on a write, while the RAM wrapper promises read data held until the
       next read. A unit that reads a word a few cycles after its read
       (the gradient unit did) works with the flop model and fails with
       the macros.
     - high
     - The macro tilings hold the last read word in the wrapper, and the
       gradient unit captures read data in the cycle after the read. The
       gate-level macro models drive X on idle cycles.
     - ``make test``: ``ram_tiling``; ``make pnr``: gate-level job
   * - CL-2
     - PRDATA and PSLVERR were decoded from PADDR in the access cycle, an
       input-to-output path with about 200 ps of slack before layout.
     - low
     - The response decode is registered in the setup phase, which APB4
       guarantees before every access. CL-9 later moved the whole response
       into flops with one wait state.
     - ``make test``: ``regs_access``, ``apb_back_to_back_*``
   * - CL-3
     - A unit input drove a RAM pin or a deep cone in the cycle it arrived.
       The warp unit's ``coarse_valid_i`` reached a row RAM address through
       the upsampler's write logic, and the port paths of the unit layouts
       gave a path between two units a bound of -64 ps.
     - high
     - Unit ports are registered on both sides where the port audit finds
       the pattern, with two-entry slices where a valid/ready pair crosses,
       so one transfer per clock is kept. The ports left unregistered are
       listed in the Sungrebe-OF Microarchitecture, section 7.5.
     - ``syn/port_audit.sh``; ``make pnr``; ``make top_sta``
   * - CL-4
     - With channel read requests in every cycle, line fills took the AR
       channel only in cycles with no channel request and waited without
       bound (87 free AR cycles, 2,001 clock cycles, with ARREADY high one
       cycle in twenty), so the first-pass worst case did not hold at the
       top level.
     - medium
     - A fill that waits behind a channel burst takes the next AR slot, so
       a fill waits at most one free AR cycle and a channel read at most
       three (Sungrebe-OF Microarchitecture, section 4).
     - ``make test``: ``fill_wait``, ``fill_wait_slow_ar``,
       ``first_pass_rough_flash_1280``, assertions of the DMA checker
   * - CL-5
     - The 64x64 three-level job took 19,969 cycles against its rate bound
       of 19,131. The sequencer formed the 12 buffer products of the
       descriptor check one after another (174 cycles a job), and every
       pyramid stage ran a replicated row below the frame (113 cycles),
       neither stated in the microarchitecture.
     - low
     - The products go one a clock into a pipelined multiplier, and a stage
       of even height runs no replicated row. The bound is derived term by
       term in the Sungrebe-OF Interface Datasheet, section 7.1.
     - ``make test``: ``cycles_64x64_three_levels``
   * - CL-6
     - The gradient unit layout missed hold at BC by 3.5 ps on a line RAM
       input. CTS built a separate tree for the macro clock pins, balanced
       at WC, whose long wires left the macros up to 25 ps after the flops
       that feed them at BC.
     - medium
     - One clock tree for macro and register clock pins.
     - ``make pnr``: gradient unit (still fails by 1.66 ps, CL-14)
   * - CL-7
     - Two buffers of the warp unit layout sat in a channel between two
       macros side by side that no ground strap crosses, because the grid
       keeps its straps 2 um from every macro.
     - medium
     - No rows within 4 um left and right of a macro, so such a channel
       holds no cells.
     - ``make pnr``: warp unit, whose power grid check passes for both
       nets on the routed layout of the current RTL
   * - CL-8
     - Every unit was laid out with 50 ps minimum delays on inputs and
       outputs. An output minimum of 50 lets an output change as early as
       the edge, while the unit behind it was hold-repaired for inputs that
       change 50 ps after it, so a path between two units was covered by
       neither side. The assembled run on synthesized netlists gave BC hold
       of -30.7 ps into the record RAM of an iteration stage from the stage
       before it.
     - high
     - Inputs keep a minimum of 50 ps and outputs get 0 ps, so the hold
       check at an output, which includes the 50 ps uncertainty, guarantees
       what the inputs assume. A first try with 0 ps at both ends left the
       router short of hold buffers at the flow's limit (721 inserted,
       -36.4 ps left) and was dropped.
     - ``make pnr``; ``make top_sta TOP_STA_STAGE=mixed``: hold between
       the routed router, pyramid unit and rest of the iteration unit is at
       least +9.3 ps at BC; the run has not been made with every unit routed
   * - CL-9
     - ``prdata_o``, ``pready_o`` and ``pslverr_o`` were formed in the access
       cycle, ``pslverr_o`` from the sequencer's job take through the
       register unit's logic. On the synthesized unit netlists that path had
       -417.8 ps of setup slack at WC.
     - high
     - The APB response leaves from flops, so every transfer has one wait
       state, and the job ports between the register unit and the sequencer
       are registered on both sides (Sungrebe-OF Interface Datasheet,
       sections 1.1 and 4).
     - ``make test``: ``apb_one_wait_state_map``,
       ``apb_reset_ends_transfer``, ``apb_bfm_wait_states``,
       ``push_sweep_across_start``, ``abort_sweep_across_completion``,
       ``failure_latch_sweep_r_slverr``; ``make top_sta``
   * - CL-10
     - Unit inputs still went into logic in the cycle they arrived: the pass
       control, beat valid and beat data of an iteration stage reached 128,
       10 and 192 line RAM pins, the DMA stop input passed 16 gate levels to
       18 macro pins and 11 outputs, and the warp fill port, the later-pass
       head and the DMA commands and readies passed five to fifteen levels.
     - medium
     - Every port toward another unit is registered on both sides
       (Sungrebe-OF Microarchitecture, section 7.5). A stage adds two cycles
       to the chain, and the DMA adds one to its stop and command paths and
       takes two from its error report, so the failure order of the
       datasheet holds.
     - ``syn/port_audit.sh``; ``make formal``: ``order_prove``,
       ``window_prove`` on the registered stage; ``make test``: abort and
       bus error tests, ``cycles_64x64_three_levels``
   * - CL-11
     - With the warp unit's pass control registered, a fill request held in
       its request buffer during a stop stayed valid in the cycle after the
       flush, when the DMA has left its stop, and the DMA took it into the
       next pass. A copy with the buffer cleared by the registered flush
       fails ``abort_l0`` on the DMA checker's fill response rule.
     - medium
     - The fill request buffer is cleared by the flush input itself, a cycle
       ahead of the rest of the unit.
     - ``make test``: ``abort_l0``
   * - CL-12
     - A read slot was counted free only a cycle after its last beat had left
       the R register, so three cycles passed from the last R beat of a
       channel burst to the AR handshake of the next burst on its slot, a
       cost the microarchitecture did not state.
     - low
     - The slot is free in the cycle its last beat is in the R register, so
       the turn-around is two cycles (the R and AR registers of the chip
       ports), stated in the microarchitecture and the bound. The burst
       address FIFO of each channel is nine deep, so a grant in the cycle of
       another burst's last beat keeps its address.
     - ``make test``: ``slot_turn`` and the assertion ``a_inflight_room``,
       ``cycles_64x64_three_levels``
   * - CL-13
     - In the assembled run with the router, the pyramid unit and the rest of
       the iteration unit routed, hold from the router's credit return flop
       into the pyramid unit is -16.2 ps at BC. The run takes the clock to
       every unit at the same time, and the pyramid unit's deeper clock tree
       puts its port clock flop 25.5 ps behind the router's at BC, more than
       the margin that the hold contract leaves on that path.
     - medium
     - The port delays of a unit are taken from the clock at one of its
       flops, so the contract holds when the chip tree reaches those flops
       of all units at the same time, as a chip tree balanced to the
       insertion delay of each unit does. The assembled run now models that
       tree with a buffer of assigned delay per unit, and checks that the
       reference flops line up. The pair meets hold by 9.3 ps at BC.
     - ``make top_sta TOP_STA_STAGE=mixed``
   * - CL-14
     - With one clock tree for macro and register clock pins (CL-6), the
       gradient unit layout still misses hold at BC by 1.66 ps, from
       ``beat_in_sample[27]`` into data input 13 of the sample row macro.
       The macro's clock pin hangs from a fourth-level clock buffer through
       66.9 ps of wire, so it gets the clock 29.7 ps after the feeding flop
       in the path's timing report, more than the flow's hold repair made up.
     - medium
     - Not fixed after the unit's second finished layout; the fixes left are a flop for the RAM inputs placed beside the
       macro, or a tree that balances the macro pins against their feeding
       flops. Listed in the known issues (Layout).
     - ``make pnr``: gradient unit (fails)
   * - CL-15
     - The first layout of the iteration stage misses hold at BC by 2.69 ps
       on row RAM data inputs. The macro needs 50 ps of hold plus the 50 ps
       clock uncertainty, and the repair after global routing left the path
       at its 5 ps margin by the estimate, from which the extraction after
       detailed routing took 7.7 ps. The macro gets the clock before the
       feeding flop, so the cause is not skew.
     - medium
     - The stage is repaired with a 15 ps hold margin, in a block of the flow
       configuration that only the stage reads. On its second layout the
       repairs reach +15.0 ps by the estimates, and extraction takes 15.7 ps
       from one path into a row RAM macro, so the stage still misses by
       0.73 ps. Not fixed further; a hold repair on the extracted
       parasitics after detailed routing is the fix left.
     - ``make pnr``: iteration stage (fails by 0.73 ps)
   * - CL-16
     - The first DMA unit layout missed hold at BC by 13.76 ps (TNS -100.86
       ps) into a register-file macro of a read beat buffer. The macro's clock
       pin hangs from a sixth-level clock buffer through 63.6 ps of wire at
       BC and gets the clock 33.7 ps after the feeding flop, and the
       extraction after detailed routing took 18.8 ps from the 5 ps margin
       that the repairs reached on the estimates. This is the skew of CL-14.
     - medium
     - Clusters of at most 10 clock sinks within 20 um (every macro of the
       unit within 13.1 um of a leaf buffer, against 48.2 um with the CTS
       defaults) and a 10 ps hold margin, in a block of the flow
       configuration that only the DMA and warp units read. A 15 ps margin
       stops at the flow's buffer limit. The second layout meets BC hold by
       3.34 ps.
     - ``make pnr``: DMA unit (passes on its second layout)
   * - CL-17
     - A frame of 4095 rows, the largest legal height, with two or more
       levels. The pyramid unit halved the level height in 12 bits, so
       4095 + 1 wrapped to zero and level 1 got no rows, while the sequencer
       computed 2048. The pyramid checker stops the job in its first pass.
     - high
     - The pyramid unit forms the rounded half in 13 bits. The package's
       ``half_up`` keeps its 12-bit form and is used only on widths, which
       are at most 1920.
     - ``make test``: ``two_levels_height_4095`` (fails on the unfixed unit)
   * - CL-18
     - With the clock sink clusters and 10 ps hold margin of CL-16, the
       gradient unit and the iteration stage still missed hold at BC into a
       line RAM macro, by 2.50 ps and 1.76 ps. The repairs had met the 10 ps
       margin on the estimates of global routing, and the extraction after
       detailed routing took 12.5 ps and at least 11.8 ps from those paths.
     - medium
     - A hold repair on the extracted parasitics after detailed routing,
       with incremental routing of the touched nets, in a block of the flow
       configuration that only these two units, the pyramid unit and the
       sequencer read.
       The gradient unit then meets BC hold by 4.67 ps, the iteration stage
       by 5.06 ps and the pyramid unit, laid out again after CL-17 and
       missing by 4.57 ps before the repair, by 0.02 ps.
     - ``make pnr``: pyramid unit, gradient unit and iteration stage
       (layout table)
   * - CL-19
     - A 31x31 two-level job on the 320/4/2 build, with CTRL.ABORT written
       1,229 cycles after the push, so that the abort reaches the sequencer
       in the cycle in which it launches the first pass after the pyramid
       pass. The failure cancelled the pass start but the sequencer still
       loaded the next pass configuration, so the datapath saw a new
       configuration with no start, and the pyramid checker, whose expected
       count follows the configuration, failed (a_count_max). The same
       happened on 1280/8/3 with 61x61 jobs.
     - medium
     - The pass configuration is loaded only when the start stands after
       the failure override. The sequencer checker now asserts that the
       configuration changes only with a start, apart from its kind turning
       to none.
     - ``make test``: ``abort_pass_window_320_4_2`` (an abort in each of the
       16 cycles before every end of a quiet gap of the bus, with the
       checkers on, then the job matched with the model); ``make pnr``:
       sequencer (layout table)

# Sungrebe-OF

Sungrebe-OF is a dense optical-flow engine in synthesizable SystemVerilog. It
takes pairs of 8-bit luma frames of up to MAX_WIDTH pixels and computes a
per-pixel motion field by three-level (PYR_LEVELS) coarse-to-fine
Horn–Schunck estimation with warping. The Jacobi iterations run through a
pipeline of NUM_STAGES stages at one pixel per clock. The block has an APB4
register port, one 128-bit AXI4 manager and a level interrupt, all on one
clock.

```
             APB4                                                  AXI4 (128 bit)
              |                                                         |
        +-----------+   job    +----------+  commands, stop   +-----------------+
        | sgof_regs |--------->| sgof_seq |------------------->|    sgof_dma     |
        |  queue,   |<---------|  passes, |<-------------------| 2 read, 3 write |
        |  FIFO,irq |  record  |  layout  |   done, errors    | channels, fill  |
        +-----------+          +----------+                   +-----------------+
              |                      | pass cfg                 |  |   |   ^  ^
             irq                     v                   R0,R1  |  | fill  |  | W0,W1,W2
                       +--------------------------------+-------+  |   |   |  |
                       |            sgof_route           (by pass kind, credits)
                       +--------------------------------+--------------------+
                         |              |               |                    |
                    +----------+  +-----------+  +-----------+  +-------------------+
                    | sgof_pyr |  | sgof_warp |->| sgof_grad |->|     sgof_iter     |
                    | 5-tap    |  | upsample, |  | Ex Ey Et, |  | NUM_STAGES Jacobi |
                    | Q8.8     |  | I2 cache, |  | C, 1/D    |  | stages, head of   |
                    | pyramid  |  | bilinear  |  | (recip)   |  | later passes      |
                    +----------+  +-----------+  +-----------+  +-------------------+
```

## Features

The features below are built and exercised by the tests named in the
verification plan.

| Feature | State |
|---|---|
| Bit-exact integer algorithm (Sungrebe-OF Algorithm), result independent of NUM_STAGES, MAX_WIDTH, latency and back-pressure | built, checked word for word against the model |
| Pyramid of the new frame stored as 16-bit Q8.8 samples, PYR_LEVELS 1 to 4, pyramid-only jobs | built |
| Coarse flow upsampling, warp on Q8.8 texels through a tiled 16-slot read cache with side fills for conflicting misses | built |
| Gradients from exact Q8.8 sums rounded to one format at every level, constant term, table-plus-Newton reciprocal, 64-bit invariant record | built |
| NUM_STAGES 2, 4 or 8 Jacobi stages, ordered-dither rounding, bypassed stages held still | built |
| AXI4 manager: 2-D strided streams of 1, 2, 4 or 8-byte elements, 8 channel reads, 32 line fills and 8 writes outstanding, window check in 33 bits | built |
| Four-entry descriptor queue, five-entry completion FIFO, interrupts, abort, failure hold | built |
| Bound assertions that every RAM and multiplier operand enable is low without a valid pixel and between jobs | built, on in every simulation |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, `rtl/sgof.f` lists the whole flow engine with its bound checkers; `rtl/sgm/` holds the stereo engine, listed by `rtl/sgm.f` |
| doc/ | interface datasheet, algorithm and error budget, microarchitecture and physical design, verification plan, design review |
| dv/model/ | bit-exact NumPy model, float64 model, scenes, case generator, endpoint error of a dumped flow; `dv/model/sgm/` the stereo model, scenes, case generator and quality measure |
| dv/unit/, dv/tb/ | unit testbenches and the top-level testbench; `dv/sgm/` the same for the stereo engine |
| dv/coverage/ | coverage run, exclusions and the bound cover points |
| dv/formal/ | SymbiYosys proofs and their simulation twins |
| dv/mutants/ | mutant table of deliberate test bugs, each applied only to a copy of the RTL, its scripts and eqy proofs |
| dv/gate/ | Icarus testbench of the synthesized netlist and the RAM macro models |
| syn/ | OpenROAD flow configuration, SDC, unit wrappers for layout and the report reader |
| sw/ | register header with the buffer sizes |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Icarus Verilog, Verible, Python 3 with NumPy and SciPy, and the OpenROAD
flow scripts for ASAP7 in `FLOW_HOME`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the four shipped builds (1280/8/3, 320/2/1, 1920/4/4, 320/4/2) and the four stereo builds (MAX_WIDTH/MAX_DISP 1280/128, 320/64, 640/64, 1920/128); waivers with reasons are in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys elaboration of the eight builds: no latch, loop, undriven or multiply driven net |
| `make test` | model self-checks and accuracy, every unit testbench and the top-level tests of both engines, each from a random initial state seeded by its name |
| `make coverage` | line and branch-arm coverage of the shipped RTL of each engine over its `make test` simulations, thresholds of 90 %, and the cover points |
| `make formal` | SymbiYosys proofs of both engines and their simulation twins; `make formal_long` adds the two long stereo covers |
| `make mutants` | the mutant tables of both engines, each fault on its own copy against its test, and the eqy equivalence proofs |
| `make perf` | the 1280x800 target tests of both engines, the warp unit on the rough scenes and the motion range |
| `make synth` | synthesis of the default build (1280/8/3) and of the stereo default build (1280/128), and slow-corner timing of each netlist |
| `make pnr` | the stock OpenROAD flow on the reduced build (320/2/3), unit by unit behind wrappers that only flatten the interface ports, because the build synthesizes to about 218,000 cells, far past 40,000; the iteration unit is laid out as one stage (`iter_stage`, instantiated NUM_STAGES times) and the rest of the unit (`iter_rest`); then `make gate` |
| `make top_sta` | timing of the assembled reduced build at WC and BC from the routed unit layouts in `TOP_STA_RESULTS`, with an assumed wire between units (`TOP_STA_STAGE=synth` takes the synthesized unit netlists) |
| `make gate` | the synthesized 320/2/1 netlist runs one job in Icarus |

The test command of CI is `.ci/run`. It installs the Python packages, checks
the tools and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make formal` and `make mutants`.

## Measured results

Each figure below names the make target that measured it. The cycle and
traffic figures are those of the default build (1280/8/3).

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| Cycles per frame pair, 1280x800, 3 levels, 16 iterations, 100-cycle read latency, translation | 6.5 M | 3.81 M | yes | `make perf` (perf_translate) |
| Same, 4-degree rotation | 6.5 M | 3.83 M | yes | `make perf` (perf_rotate_4deg) |
| Same, independent noise frames | 6.5 M | 3.82 M | yes | `make perf` (perf_noise_pair) |
| Same, the four fixed accuracy scenes | 6.5 M | 3.81 to 3.82 M | yes | `make perf` (perf_acc_translate, perf_acc_rotate, perf_acc_zoom, perf_acc_mixed) |
| DRAM bytes per level-0 pixel, 16 iterations, each scene above | 48 | 42.87 to 43.29 | yes | `make perf` |
| DRAM bytes per level-0 pixel, 8 iterations, translation | 14 | 11.38 | yes | `make perf` (perf_bytes_8_iters) |
| Mean endpoint error of the model against float64, fixed scenes, 1280x800 | 0.03 px | 0.0049 to 0.0050 px | yes | `make test` (model_accuracy) |
| Maximum endpoint error of the model against float64, same four fixed scenes | 0.25 px | 0.063 to 0.142 px | yes, on the four fixed scenes only | `make test` (model_accuracy) |
| Mean and maximum endpoint error of the model against float64, the four fixed motions on twelve other textures (48 scenes), 1280x800 | 0.03 / 0.25 px | mean 0.0048 to 0.0051 px; max 0.048 to 0.643 px, over 0.25 px in 8 scenes | mean yes, max no (known issues) | `make perf` (accuracy_textures) |
| Endpoint error of the engine's own flow, fixed scenes at 320x200 | 0.03 / 0.25 px | mean 0.0049 to 0.0050, max 0.025 to 0.084 px | yes, on the four fixed scenes | `make test` (acc_*_320x200) |
| Endpoint error of the engine's own flow, fixed scenes at 1280x800 | 0.03 / 0.25 px | mean 0.0049 to 0.0050, max 0.063 to 0.142 px | yes, on the four fixed scenes | `make perf` (perf_acc_*) |
| Line and branch-arm coverage of the shipped RTL over the `make test` simulations | 90 % | 98.97 % (962 of 972) and 99.09 % (1,204 of 1,215), every cover point hit | yes | `make coverage` |
| Proofs: raster order and stage windows of the stage array (16 x 3 frame, NUM_STAGES 2), no referenced cache line overwritten (warp tag stage) | | k-induction, all pass, `formal: 13 passed, 0 failed` | yes | `make formal` |
| Mutants: 30 one-line faults in the table | | 25 killed, 4 proved equivalent by eqy, 1 waived | yes | `make mutants` |
| First-pass warp cycles per pixel in the warp unit, stated worst case 17 | | 1.05 (16-row random band), 2.95 (64-row band) | | `make test` (warp_rough_cycles, warp_rough_wide_cycles) |
| First-pass cycles per pixel at the top level, rough flow at 1280 wide, levels 0, 1 and 2 | max(R, 128) / 8 + 1 at the fill round trip R: 21.62, 21.75 and 23.00 | 3.81, 2.24 and 1.45 | yes | `make test` (first_pass_rough_flash_1280) |
| Longest wait of a line fill and of a channel read for the AR channel, in free AR cycles | 1 and 3 (stated) | asserted in every simulation, no assertion failure | yes | `make test` (fill_wait, fill_wait_slow_ar and the DMA checker) |
| Cycles of the 64x64 three-level job, rows under 256 bytes | 20,540 (derived bound) | 19,845 | yes | `make test` (cycles_64x64_three_levels) |
| Motion range tracked, translation along x, 3 levels | | 6.5 px | | `make perf` (motion_range) |
| Read rate of read channel 1 beside line fills | | 0.993 element per clock | | `make test` (all_with_fill) |
| Cells, RAM macros and macro outline area, default build | | 439,416 cells, 171 macros, 79,728 um2 | | `make synth` |
| Setup slack at the slow corner, default build, after synthesis (ideal wires) | 208 ps (10 % of the period) | +435.3 ps, no endpoint under 208 ps | yes | `make synth` |
| Unit layouts of the reduced build (320/2/3) | routed, no DRC, power grid connected, no negative slack at WC and BC | pass on the current RTL for all nine: pyramid unit, router, rest of the iteration unit, register unit, sequencer, DMA unit, warp unit, gradient unit and iteration stage; the least BC hold slack is +0.02 ps (pyramid unit) | yes | `make pnr` |
| Setup slack of the worst path between two units, assembled design on the synthesized unit netlists, 150 um wires between units | 0 ps | +1,274.1 ps at WC, +1,681.2 ps at BC | yes | `make top_sta TOP_STA_STAGE=synth` |
| Gate-level job, 320/2/1 netlist, 16x16, started from X | | DONE after 480 cycles, flow matches the model, every control output known after reset | yes | `make gate` |

Every figure of the table was measured on the current RTL with the make
target that it names, except the `make perf` and `make top_sta` figures,
which were measured before the pyramid unit's level-height fix and before
the sequencer loaded its pass configuration only with the pass start. The
fix changes only the height of a level below a frame of 4095 rows, which no
perf job uses, and the load changes no cycle of a job that does not fail.
The load adds a path inside the sequencer from its abort input to the
configuration flops, which its layout meets with +826.7 ps against the port
budget (microarchitecture, section 7.5). `make perf` ran with the simulation models built without C++
optimization (`--opt=-O0`), which changes no cycle or byte count, and every
perf run matched the model word for word (11 passed, 0 failed, 5,696 s with
two workers). `make synth` fails when either default build has negative
setup slack or any endpoint under the 208 ps margin, so the setup rows of
both engines rest on its exit status.

## Release 1.0

Release 1.0 of the optical-flow engine is the commit tagged `v1.0`
(f3215d4). Its sign-off figures are listed below, each with the make target
that measured it. Since the release, the sequencer loads its pass
configuration only with the pass start, so its layout was made again; the
measured results above give the figures of the current RTL.

| Check | Result | Make target |
|---|---|---|
| Unit layouts of the reduced build (320/2/3), all nine units | routed, no DRC violation, power grid connected, no negative slack at WC or BC; least BC hold slack +0.02 ps (pyramid unit), least WC setup slack +404.7 ps (warp unit); figures per unit in the microarchitecture, section 7.4 | `make pnr` |
| Gate-level job on the synthesized 320/2/1 netlist, started from X in Icarus | DONE after 480 cycles, 1,024 flow bytes match the model, every control output known after reset (on the release RTL, 10 min) | `make gate` |
| CI on a clean clone with an empty HOME | passed on f9e389d in 31 min on the 8-core build machine: lint 20 s, elab 58 s, test 527 s (520 passed, 0 failed, one listed known issue), coverage 10 s, formal 887 s (24 passed), mutants 325 s (30 and 30 passed); after that commit only the documents changed | `.ci/run` |

## Stereo disparity engine

`sgof_sgm_top` is a companion block, usable without the optical-flow
engine: a semi-global-matching stereo engine for a rectified pair of 8-bit
frames up to MAX_WIDTH pixels wide (320 to 1920, default 1280) with 32 to
MAX_DISP disparities (64 or 128, default 128). It forms the 7x7 census of
both frames, 16 Hamming costs per clock, four aggregation paths (left,
top-left, top, top-right) and their sum, and selects the disparity with a
1/16 px parabola offset and a left-right check. Rows run in pairs, the odd
row 8 pixels behind the even row, so every intermediate term stays on chip
and a job reads each frame once and writes the 16-bit map once. It has its
own APB4 registers, 128-bit AXI4 manager and interrupt, with the ports of
the flow engine, and shares only library modules and the DMA channel
modules with it. Its documents are the stereo engine interface datasheet,
algorithm, microarchitecture, verification plan and design review in
`doc/sgm_*.rst`, and its register header is `sw/sgof_sgm_regs.h`.

```
   APB4 --> sgof_sgm_regs --job--> sgof_sgm_seq --commands--> sgof_sgm_dma <--> AXI4
            queue, FIFO, irq        check, drain                 2 read, 2 write
                                         | start, flush          |            ^
                                         v                       | bytes      | words
            sgof_sgm_census --> sgof_sgm_cost --> sgof_sgm_agg --> sgof_sgm_select
            line buffers,       16 Hamming        4 paths, path    minima, divider,
            census, head        distances         RAMs, skew, S    right disparity
```

The features below are built, wired into `sgof_sgm_top` and exercised by
the top-level tests.

| Feature | State |
|---|---|
| Bit-exact algorithm (stereo engine algorithm), result independent of MAX_WIDTH, MAX_DISP, latency and back-pressure | built, every map word matched with the model |
| NDISP 32 to MAX_DISP in steps of 16 at a pixel-pair period of 2 NDISP/16 clocks, with single-port path RAMs whose writes wait for free clocks | built |
| Subpixel offset from a pipelined shift-subtract divider, right disparity, left-right check with LR_MAX 0 to 3 | built |
| DMA from the flow engine's channel modules: two 2-D read and two 2-D write channels, eight reads and eight writes outstanding, window check on every burst | built |
| Four-entry descriptor queue, shadow copy, five-entry completion FIFO, interrupts, push refusal, abort that empties the queue, failed jobs that let the queue go on | built |
| Builds MAX_WIDTH 320, 640, 1280 and 1920 with MAX_DISP 64 and 128 | linted and elaborated; jobs run on 320/64, 640/64, 1280/128 and 1920/128 |

The stereo engine's figures are listed below. Each names the make target
that measured it.

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| Cycles per frame pair, 1280x800, NDISP 128, 100-cycle read latency, default build | 8.5 M | 8,198,866 on each of the four fixed scenes | yes | `make perf` (perf_sgm_*_ndisp_128) |
| Same, NDISP 64 | 4.3 M | 4,102,738 on each of the four fixed scenes | yes | `make perf` (perf_sgm_*_ndisp_64) |
| DRAM bytes per pixel, counted by the memory model, same runs | 4.2 | 4.000 | yes | `make perf` |
| Non-occluded pixels marked valid, fixed scenes at 1280x800, NDISP 64 and 128 | at least 90 % | 98.55 to 99.97 % | yes | `make test` (sgm_quality_1280) |
| Valid non-occluded pixels more than 1 px from the truth, same | at most 5 % | 0.00 to 1.47 % | yes | `make test` (sgm_quality_1280) |
| Mean absolute error of valid non-occluded pixels, same | at most 0.35 px | 0.128 to 0.233 px | yes | `make test` (sgm_quality_1280) |
| Same three figures at 320x200, NDISP 64 | as above | box scene 0.412 px mean error, others met | no (known issues) | `make test` (sgm_quality_320) |
| Cells, RAM macros and macro outline area, default build 1280/128 | | 364,978 cells, 732 macros, 199,130 um2 | | `make synth` |
| Setup slack at the slow corner, default build, after synthesis (ideal wires) | 208 ps (10 % of the period) | +664.5 ps, no endpoint under 208 ps | yes | `make synth` |
| Proofs on a formal-only build below the product range (32 wide, NDISP 32, heights 8 and 9): row A reads from each path RAM the words the B row above wrote, row B reads from each skew buffer the words row A wrote, every pixel leaves its write stream once in raster order | | k-induction at depths 12 and 20, all pass; a cover reaches the end of a job | yes | `make formal` |
| Mutants: 30 one-line faults in the stereo table | | 25 killed, 5 proved equivalent by eqy, none waived | yes | `make mutants` |
| Line and branch-arm coverage of the stereo RTL over the stereo simulations | 90 % | 99.33 % (593 of 597) and 99.30 % (707 of 712) | yes | `make coverage` |

The quality figures are those of the bit-exact model, and the engine's map
matches the model word for word on the same scenes at 320x200 (`make test`)
and at 1280x800 (`make perf`, whose eight runs took 431 to 1,180 s each with
the models built without C++ optimization). The cycle counts are the same on
every scene, because the engine never waits on its data: 8,192,128 and
4,096,064 of them are the steps of section 7 of the interface datasheet, and
the rest is the read of the first rows and the pipeline depth. The synthesis figures come from `make synth`
on the current stereo RTL; no stereo build has been placed or routed.

## Known issues

The list below holds every test that fails, every target missed and every
check not yet run. A listed failing test still runs in `make test` and is
reported there, but does not fail CI (`dv/known_issues.txt`).

| Item | State and reason |
|---|---|
| Narrow-level rate | `cycles_64x64_three_levels` passes (19,845 cycles against the bound of 20,540 that the datasheet derives term by term in section 7.1). The read-slot turn-around is two cycles, the R and AR registers of the chip ports, stated in the microarchitecture (section 4) and counted in the bound. The bound holds only while every I2 row is filled once in each first pass, which the test checks, and while a four-beat line fill makes its round trip in at most the 128 cycles that the first-pass rate assumes, which it does not check. Computed outside the test lists on an earlier RTL and bound for the other full-rate one-level and three-level cases, it held for 23 of 25. It failed for `one_level_latency_300`, whose fills take over 300 cycles, and did not apply to `noise_three_levels`, whose first passes fill some I2 rows more than once. |
| First cycle after reset | The reset tests (`reset_in_*`) make an APB access in the first cycle after reset ends and check that no AXI VALID rises and that the next job runs correctly, and `apb_reset_ends_transfer` ends a write by a one-cycle reset in its setup, first and second access cycle and reads in the first cycle after it. `reset_one_cycle` and `sgm_reset_one_cycle` (on three builds each) drive twelve one-cycle resets into running jobs with reads and writes outstanding, in every pass kind of the flow engine, read in the first cycle after each and check PREADY two cycles later, then match a job with the model. Their reset points lie on the timeline of a reference run, which later runs repeat because the bus model reseeds in reset. No AXI handshake can be made in that cycle, because the block issues no request before a job is pushed over APB. |
| Fill wait and first-pass rate | A line fill waits at most one free AR cycle and a channel read at most three (microarchitecture, section 4), and the DMA checker asserts both in every simulation. The wait starts at a request inside the block and cannot be seen at the chip ports, so the top-level testbench does not check it. The testbench's line-fill length rule was not tried on an altered copy of the testbench (verification plan, section 5.4). The stated worst case of a first pass is `max(R, 128) / 8 + 1` cycles per pixel at a fill round trip of R cycles (interface datasheet, section 7). `first_pass_rough_flash_1280` measures 3.81, 2.24 and 1.45 cycles per pixel at levels 0, 1 and 2 and checks each against the bound at the round trip it measured at the port plus the 6 cycles of the warp unit (21.62, 21.75 and 23.00), a lower bound of the stated round trip because a fill's wait for the AR channel is not seen at the port. |
| Maximum endpoint error on other textures | The maximum endpoint error against float64 (0.25 px) holds on the four fixed scenes but not with every texture. With the same four motions and settings on twelve other textures (`make perf`, `accuracy_textures`, listed in `dv/known_issues.txt`), the model's maximum passes the limit in 8 of 48 scenes, at 0.251 to 0.643 px (acc_translate with seeds 5, 6, 10 and 11, acc_rotate with 0 and 1, acc_mixed with 4 and 7), while the mean stays at 0.0048 to 0.0051 px. Every pixel over the limit lies within 8 px of the frame border, where the brightness constraint is poorly conditioned: with an 8 px border left out, the largest maximum is 0.041 px. Rounding the flow to its 7 fraction bits alone (the quantization floor) passes the limit in five of the 48 scenes, at up to 0.628 px. These 48 scenes were run on the model only; the engine's flow matches the model word for word in every top-level test. The algorithm document gives the figures (section 4.4). |
| Pyramid input rate | A pyramid stage spends one or two extra slots per row, so level 0 is taken at 0.992 to 0.9995 pixel per clock (pyramid unit tests). |
| Mutant waiver | M09 (the reset value of a configuration register of the warp unit) is waived with its reason in the table. M19, M25, M28 and M33 are proved equivalent by eqy. Six rows left the table because their lines are gone (M02, M10, M16, M17, M20, M34), and six were drawn to replace them. |
| Formal scope | The stage-array proofs compare tag bits only and cover one configuration (16 x 3 frame, NUM_STAGES 2), and they do not prove that a later pass gets the credit it needs to drain. Their harness assumes no two pass starts in consecutive cycles and no beat or stream element in the cycle of the registered start, which the simulation twins do not assume. The read-cache proof covers the warp tag stage alone at MAX_WIDTH 128 with a latency FIFO of two entries and at most two fills outstanding, the rest of the unit replaced by small models; deeper FIFOs and more fills run in simulation only. The three faults planted in the stage array to show that the proofs can fail were each run on a copy of the current stage, and each makes its proof fail in the induction step (verification plan, section 8.7). |
| Unit ports | Every unit port toward another unit is registered on both sides and passes the port audit (`syn/port_audit.sh`, microarchitecture, section 7.5). On the chip side `pready_o` is a flop gated with `rst_ni`, so that PREADY is low in every reset cycle, and the AXI VALID and READY outputs are gated the same way. These inputs are at the limit of four gate levels (microarchitecture, section 7.5): four of the rest of the iteration unit, `pass_start_i` of the warp unit, one ready into the router, `rd0_ready_i` of the DMA unit, `job_cpl_valid_i` of the register unit and `dma_err_valid_i` of the sequencer, and on the chip side `psel_i`, `penable_i` and `pstrb_i`. Another synthesis could put them past it. |
| Quiet window after a failure | No burst may start from the sixth cycle after a failing response or an abort write (interface datasheet, section 4.2). The bus model checks this in every bus-error and abort run, and a test line may tighten the limit but not loosen it. With the limit tightened (`+quiet_slack`) in one set of runs outside CI, the listed tests at their own bus latencies left 3 cycles to spare on the R path, 2 on the B path and 2 on the abort path. At a bus latency of 1 the R path leaves 1 cycle, and two bus-error tests at that latency (`bus_error_r_slverr_l2_latency_1`, `bus_error_r_slverr_later_l0_latency_1`) are now listed. By the microarchitecture (section 4) the last burst after a failing R beat starts at the latest in the fourth cycle after it, one cycle inside the five, which is the case the two tests at a bus latency of 1 reach. The margin figures come from that one set of runs and are not a CI check. |
| Length of the DMA top module | `sgof_dma.sv` holds 725 lines after the command registers were added, past the split at about 600 lines of logic that the house style sets. It has not been split. |
| Assembled-design timing | The full run of `make top_sta` needs the routed netlist and parasitics of every unit, so it has not been made. On the synthesized unit netlists of the current RTL, with 150 um wires between units, no path between two units has negative setup at either corner (least slack +1,274.1 ps at WC, sequencer to warp unit; before the port changes it was -417.8 ps, sequencer to `pslverr_o`). A mixed run (`make top_sta TOP_STA_STAGE=mixed`) with the three routed units (router, pyramid unit, rest of the iteration unit) and the synthesized netlists of the rest gives, between two routed units, setup of at least +1,338.7 ps at WC and +1,670.3 ps at BC and hold of at least +80.0 ps at WC and +9.3 ps at BC. The run models the chip clock tree as balanced to the flop from which each unit takes its port delays (microarchitecture, section 7.2). Before that model it took the clock to every unit at the same time and gave -16.2 ps of hold at BC from the router into the pyramid unit, whose tree is deeper. Paths into or out of a synthesized unit miss hold by up to 2.4 ps at BC, because those netlists have no hold repair, and are not a layout result. A second mixed run with the sequencer, the DMA unit and the iteration stage routed gives, between the sequencer and the DMA unit, hold of at least +98.7 ps at WC and +17.8 ps at BC and setup of at least +1,148.4 ps at WC and +1,583.6 ps at BC. A third mixed run with the passing layouts of the DMA and warp units routed gives, between those two units, hold of at least +112.4 ps at WC and +25.4 ps at BC and setup of at least +1,276.4 ps at WC and +1,637.2 ps at BC; its paths into or out of a synthesized unit miss hold by up to 2.35 ps at BC, for the reason above. The routed netlists of the other units were not kept, so the three mixed runs cover different routed units, and no run has had every unit routed. |
| Layout | `make pnr` passes on the current RTL and constraint file for all nine units of the reduced build (microarchitecture, section 7.4). The gradient unit and the iteration stage missed hold at BC into a line RAM macro after two layouts each with the earlier settings, and again with the clock sink clusters and 10 ps margin of the DMA and warp units (by 2.50 and 1.76 ps), because the extraction after detailed routing took more than the margin from paths that met it on the estimates. Their second layouts with those settings repair hold once more after detailed routing, on the extracted parasitics, and pass (BC hold +4.67 and +5.06 ps). The pyramid unit, laid out again after its level-height fix, missed by 4.57 ps and passes with the same repair, at +0.02 ps, with no margin to spare. The sequencer, laid out again after the change of its configuration load, missed BC hold by 0.31 ps between two of its own flops and passes with the same repair, at +5.04 ps. The repair runs in a block of the flow configuration that only these four units read; the DMA and warp units pass without it and were not laid out again, so no single setting has been shown to serve every unit with macros. The repair routes the touched nets with a second pass of the detailed router in the same session, which took 12 to 26 min per unit. The three layouts were routed from the placement and global routing of their first layouts of this configuration. DMA unit: WC +488.2/+29.8 ps, BC +656.2/+3.3 ps, 20.6 GB in detailed routing with six threads. Warp unit: WC +404.7/+27.5 ps, BC +1018.7/+2.0 ps, 18.7 GB with seven threads; nine of its 58 macro clock pins hang from tree buffers up to 56.4 um away. The gate-level job ran on the synthesized 320/2/1 netlist, not on a routed one. |
| Stereo quality at 320x200 | `sgm_quality_320` measures the three quality figures of the bit-exact model on the four fixed scenes at 320x200 with NDISP 64, below the 1280x800 at which the targets are set. The box scene misses the mean-error figure (0.412 px against 0.35 px), because the left and upper paths carry the background's disparity up to six rows into the top of the box and the box's up to seven rows into the background below it. The test is listed in `dv/known_issues.txt`. Every scene meets all three targets at 1280x800 (`sgm_quality_1280`). |
| Stereo window errors | A valid descriptor gives every stream a window that holds all of its rows, so no top-level test reaches WINDOW_ERROR. The window check of the channels is tested in the stereo DMA unit's tests (`sgm_window_error`) and by the flow engine's tests of the same channel modules. |
| Stereo requests that meet | Abort and an error in one cycle, a push in the cycle a job starts with the queue full, a write-one-to-clear of IRQ_STATUS in the cycle its cause is set, and a pop with a new record are tested in the control unit tests against a stand-in of the DMA unit (`sgm_abort_sweep`, `sgm_push_at_start_sweep`, `sgm_irq`, `sgm_cpl_full`), not at the top level. Reset is tested at the top level during reads and during writes and in the first cycle after it, and in the setup, first and second access cycle of STATUS reads and TAG writes (`sgm_reset_one_cycle`), not in every APB cycle of every register. |
| Stereo storage bounds | The aggregator's staging FIFOs hold 2G-1 = 15 words, of which at most 7 were seen, and the select unit's stores are sized for at least two groups per pixel and a drain of one word per clock. Assertions check both in every simulation, and no proof bounds them. |
| Stereo physical design | The stereo default build and the 320/64 build are synthesized and meet the clock at the slow corner on ideal wires. The 640/64 and 1920/128 builds were not synthesized, and no stereo build has been placed or routed. The census line buffers are 20 RAMs of MAX_WIDTH/16 words, which tile into many small macros. |
| Stereo formal scope | The stereo proofs cover one geometry (32 wide, NDISP 32, so two groups a pixel) with data cut to free values, and check addresses, enables and order, not data. The covers `sgm_read_cover` and `sgm_select_cover` take 20 and 40 minutes and run only in `make formal_long`, outside CI; the select harness's cover does not reach the end of a job, which only `sgm_job_cover` of the aggregator harness shows. Larger groups, widths and staging depths are checked in simulation only. |
| Stereo DMA glue | The stereo DMA unit instantiates the flow engine's channel, arbiter and error modules, but its AXI glue (AR and AW arbitration, W order, B and R routing, reset gating) repeats about 200 lines of the flow engine's DMA top module, and its register unit repeats about 30 lines of the flow engine's APB timing. A shared module would change the flow engine's DMA and register units, so it was left for after the release. |
| CI time | A `.ci/run` of the current RTL and testbench on a clean clone with an empty HOME, on the eight cores of the build machine, passed in 30.2 min: lint 25 s, elab 44 s, test 500 s (529 passed, 0 failed; `sgm_quality_320` failed as a listed known issue), coverage 9 s (flow engine lines 98.97 % and branch arms 99.09 %, stereo engine 99.33 % and 99.30 %), formal 892 s (24 passed), mutants 335 s (30 passed in each table); lint, elab and test took 9.5 min. A second run of the same commit alone, pinned to two cores so that `nproc` gave 2, passed in 59.0 min with the same results (lint 22 s, elab 54 s, test 1,577 s, coverage 8 s, formal 1,198 s, mutants 682 s), inside the two hours allowed on a 2-core machine; there lint, elab and test took 27.5 min, past their ten-minute aim. The two cores were part of the build machine, not a separate machine. |


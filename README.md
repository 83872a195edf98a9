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
| rtl/ | RTL, one module per file, `rtl/sgof.f` lists the whole design with its bound checkers |
| doc/ | interface datasheet, algorithm and error budget, microarchitecture and physical design, verification plan, design review |
| dv/model/ | bit-exact NumPy model, float64 model, scenes, case generator, endpoint error of a dumped flow |
| dv/unit/, dv/tb/ | unit testbenches and the top-level testbench |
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
| `make lint` | Verilator -Wall and slang on the four shipped builds (1280/8/3, 320/2/1, 1920/4/4, 320/4/2); waivers with reasons are in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys elaboration of the four builds: no latch, loop, undriven or multiply driven net |
| `make test` | model self-checks and accuracy, every unit testbench and the top-level tests, each from a random initial state seeded by its name |
| `make coverage` | line and branch-arm coverage of the shipped RTL over the `make test` simulations, thresholds of 90 %, and the cover points |
| `make formal` | SymbiYosys proofs and their simulation twins |
| `make mutants` | the mutant table, each fault on its own copy against its test, and the eqy equivalence proofs |
| `make perf` | the 1280x800 target tests, the warp unit on the rough scenes and the motion range |
| `make synth` | synthesis of the default build (1280/8/3) and slow-corner timing of its netlist |
| `make pnr` | the stock OpenROAD flow on the reduced build (320/2/3), unit by unit behind wrappers that only flatten the interface ports, because the build synthesizes to about 218,000 cells, far past 40,000; the iteration unit is laid out as one stage (`iter_stage`, instantiated NUM_STAGES times) and the rest of the unit (`iter_rest`); then `make gate` |
| `make top_sta` | timing of the assembled reduced build at WC and BC from the routed unit layouts in `TOP_STA_RESULTS`, with an assumed wire between units (`TOP_STA_STAGE=synth` takes the synthesized unit netlists) |
| `make gate` | the synthesized 320/2/1 netlist runs one job in Icarus |

The test command of CI is `.ci/run`. It installs the Python packages, checks
the tools and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make formal` and `make mutants`.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| Cycles per frame pair, 1280x800, 3 levels, 16 iterations, 100-cycle read latency, translation | 6.5 M | 3.81 M | yes | `make perf` (perf_translate) |
| Same, 4-degree rotation | 6.5 M | 3.83 M | yes | `make perf` (perf_rotate_4deg) |
| Same, independent noise frames | 6.5 M | 3.82 M | yes | `make perf` (perf_noise_pair) |
| Same, the four fixed accuracy scenes | 6.5 M | 3.81 to 3.82 M | yes | `make perf` (perf_acc_translate, perf_acc_rotate, perf_acc_zoom, perf_acc_mixed) |
| DRAM bytes per level-0 pixel, 16 iterations, each scene above | 48 | 42.87 to 43.29 | yes | `make perf` |
| DRAM bytes per level-0 pixel, 8 iterations, translation | 14 | 11.38 | yes | `make perf` (perf_bytes_8_iters) |
| Mean endpoint error of the model against float64, fixed scenes, 1280x800 | 0.03 px | 0.0049 to 0.0050 px | yes | `make test` (model_accuracy) |
| Maximum endpoint error of the model against float64, same | 0.25 px | 0.063 to 0.142 px | yes | `make test` (model_accuracy) |
| Endpoint error of the engine's own flow, fixed scenes at 320x200 | 0.03 / 0.25 px | mean 0.0049 to 0.0050, max 0.025 to 0.084 px | yes | `make test` (acc_*_320x200) |
| Endpoint error of the engine's own flow, fixed scenes at 1280x800 | 0.03 / 0.25 px | mean 0.0049 to 0.0050, max 0.063 to 0.142 px | yes | `make perf` (perf_acc_*) |
| Line and branch-arm coverage of the shipped RTL over the `make test` simulations | 90 % | 98.97 % (963 of 973) and 99.09 % (1,202 of 1,213), every cover point hit | yes | `make coverage` |
| Proofs: raster order and stage windows of the stage array (16 x 3 frame, NUM_STAGES 2), no referenced cache line overwritten (warp tag stage) | | k-induction, all pass, `formal: 13 passed, 0 failed` | yes | `make formal` |
| Mutants: 30 one-line faults in the table | | 25 killed, 4 proved equivalent by eqy, 1 waived | yes | `make mutants` |
| First-pass warp cycles per pixel in the warp unit, stated worst case 17 | | 1.05 (16-row random band), 2.95 (64-row band) | | `make test` (warp_rough_cycles, warp_rough_wide_cycles) |
| First-pass cycles per pixel at the top level, rough flow at 1280 wide, levels 0, 1 and 2 | max(R, 128) / 8 + 1 at the fill round trip R: 21.62, 21.75 and 23.00 | 3.81, 2.24 and 1.45 | yes | `make test` (first_pass_rough_flash_1280) |
| Longest wait of a line fill and of a channel read for the AR channel, in free AR cycles | 1 and 3 (stated) | asserted in every simulation, no assertion failure | yes | `make test` (fill_wait, fill_wait_slow_ar and the DMA checker) |
| Cycles of the 64x64 three-level job, rows under 256 bytes | 20,540 (derived bound) | 19,845 | yes | `make test` (cycles_64x64_three_levels) |
| Motion range tracked, translation along x, 3 levels | | 6.5 px | | `make perf` (motion_range) |
| Read rate of read channel 1 beside line fills | | 0.993 element per clock | | `make test` (all_with_fill) |
| Cells, RAM macros and macro outline area, default build | | 438,640 cells, 171 macros, 79,728 um2 | | `make synth` |
| Setup slack at the slow corner, default build, after synthesis (ideal wires) | 208 ps (10 % of the period) | +435.3 ps, no endpoint under 208 ps | yes | `make synth` |
| Unit layouts of the reduced build (320/2/3) | routed, no DRC, power grid connected, no negative slack at WC and BC | pass on the current RTL: pyramid unit, router, rest of the iteration unit, register unit, sequencer, DMA unit (second layout), warp unit; gradient unit misses BC hold by 1.66 ps after two layouts; iteration stage misses BC hold by 0.73 ps after two layouts (see known issues, Layout) | no | `make pnr` |
| Setup slack of the worst path between two units, assembled design on the synthesized unit netlists, 150 um wires between units | 0 ps | +1,274.1 ps at WC, +1,681.2 ps at BC (before the port changes -417.8 ps at WC) | yes | `make top_sta TOP_STA_STAGE=synth` |
| Gate-level job, 320/2/1 netlist, 16x16, started from X | | DONE after 480 cycles, flow matches the model, every control output known after reset | yes | `make gate` |

Every figure of the table was measured on the current RTL with the make
target that it names, except the figure marked as before the port changes,
which is kept for comparison. `make perf` ran with the simulation models built
without C++ optimization (`--opt=-O0`), which changes no cycle or byte count,
and every perf run matched the model word for word (11 passed, 0 failed,
5,696 s with two workers).

## Known issues

The list below holds every test that fails, every target missed and every
check not yet run. A listed failing test still runs in `make test` and is
reported there, but does not fail CI (`dv/known_issues.txt`).

| Item | State and reason |
|---|---|
| Narrow-level rate | `cycles_64x64_three_levels` passes (19,845 cycles against the bound of 20,540 that the datasheet derives term by term in section 7.1, where the history of the bound keeps the first figure of 19,131 and why each later figure changed). The read-slot turn-around is two cycles, the R and AR registers of the chip ports, stated in the microarchitecture (section 4) and counted in the bound. The bound holds only while every I2 row is filled once in each first pass, which the test checks, and while a four-beat line fill makes its round trip in at most the 128 cycles that the first-pass rate assumes, which it does not check. Computed outside the test lists on an earlier RTL and bound for the other full-rate one-level and three-level cases, it held for 23 of 25. It failed for `one_level_latency_300`, whose fills take over 300 cycles, and did not apply to `noise_three_levels`, whose first passes fill some I2 rows more than once. |
| First cycle after reset | The reset tests (`reset_in_*`) make an APB access in the first cycle after reset ends and check that no AXI VALID rises and that the next job runs correctly, and `apb_reset_ends_transfer` ends a write by a one-cycle reset in its setup, first and second access cycle and reads in the first cycle after it. No AXI handshake can be made in that cycle, because the block issues no request before a job is pushed over APB. |
| Fill wait and first-pass rate | A line fill waits at most one free AR cycle and a channel read at most three (microarchitecture, section 4), and the DMA checker asserts both in every simulation. The wait starts at a request inside the block and cannot be seen at the chip ports, so the top-level testbench does not check it. The testbench's line-fill length rule was not tried on an altered copy of the testbench (verification plan, section 5.4). The stated worst case of a first pass is `max(R, 128) / 8 + 1` cycles per pixel at a fill round trip of R cycles (interface datasheet, section 7). `first_pass_rough_flash_1280` measures 3.81, 2.24 and 1.45 cycles per pixel at levels 0, 1 and 2 and checks each against the bound at the round trip it measured at the port plus the 6 cycles of the warp unit (21.62, 21.75 and 23.00), a lower bound of the stated round trip because a fill's wait for the AR channel is not seen at the port. |
| Pyramid input rate | A pyramid stage spends one or two extra slots per row, so level 0 is taken at 0.992 to 0.9995 pixel per clock (pyramid unit tests). |
| Mutant waiver | M09 (the reset value of a configuration register of the warp unit) is waived with its reason in the table. M19, M25, M28 and M33 are proved equivalent by eqy. Six rows left the table because their lines are gone (M02, M10, M16, M17, M20, M34), and six were drawn to replace them. |
| Formal scope | The stage-array proofs compare tag bits only and cover one configuration (16 x 3 frame, NUM_STAGES 2), and they do not prove that a later pass gets the credit it needs to drain. Their harness assumes no two pass starts in consecutive cycles and no beat or stream element in the cycle of the registered start, which the simulation twins do not assume. The read-cache proof covers the warp tag stage alone at MAX_WIDTH 128 with a latency FIFO of two entries and at most two fills outstanding, the rest of the unit replaced by small models; deeper FIFOs and more fills run in simulation only. The three faults planted in the stage array to show that the proofs can fail were each run on a copy of the current stage, and each makes its proof fail in the induction step (verification plan, section 8.7). |
| Unit ports | Every unit port toward another unit is registered on both sides and passes the port audit (`syn/port_audit.sh`, microarchitecture, section 7.5). On the chip side `pready_o` is a flop gated with `rst_ni`, so that PREADY is low in every reset cycle, and the AXI VALID and READY outputs are gated the same way. These inputs are at the limit of four gate levels (microarchitecture, section 7.5): four of the rest of the iteration unit, `pass_start_i` of the warp unit, one ready into the router, `rd0_ready_i` of the DMA unit, `job_cpl_valid_i` of the register unit and `dma_err_valid_i` of the sequencer, and on the chip side `psel_i`, `penable_i` and `pstrb_i`. Another synthesis could put them past it. |
| Quiet window after a failure | No burst may start from the sixth cycle after a failing response or an abort write (interface datasheet, section 4.2). The bus model checks this in every bus-error and abort run, and a test line may tighten the limit but not loosen it. With the limit tightened (`+quiet_slack`) in one set of runs outside CI, the listed tests at their own bus latencies left 3 cycles to spare on the R path, 2 on the B path and 2 on the abort path. At a bus latency of 1 the R path leaves 1 cycle, and two bus-error tests at that latency (`bus_error_r_slverr_l2_latency_1`, `bus_error_r_slverr_later_l0_latency_1`) are now listed. By the microarchitecture (section 4) the last burst after a failing R beat starts at the latest in the fourth cycle after it, one cycle inside the five, which is the case the two tests at a bus latency of 1 reach. The margin figures come from that one set of runs and are not a CI check. |
| Length of the DMA top module | `sgof_dma.sv` holds 725 lines after the command registers were added, past the split at about 600 lines of logic that the house style sets. It has not been split. |
| Assembled-design timing | The full run of `make top_sta` needs the routed netlist and parasitics of every unit, so it has not been made. On the synthesized unit netlists of the current RTL, with 150 um wires between units, no path between two units has negative setup at either corner (least slack +1,274.1 ps at WC, sequencer to warp unit; before the port changes it was -417.8 ps, sequencer to `pslverr_o`). A mixed run (`make top_sta TOP_STA_STAGE=mixed`) with the three routed units (router, pyramid unit, rest of the iteration unit) and the synthesized netlists of the rest gives, between two routed units, setup of at least +1,338.7 ps at WC and +1,670.3 ps at BC and hold of at least +80.0 ps at WC and +9.3 ps at BC. The run models the chip clock tree as balanced to the flop from which each unit takes its port delays (microarchitecture, section 7.2). Before that model it took the clock to every unit at the same time and gave -16.2 ps of hold at BC from the router into the pyramid unit, whose tree is deeper. Paths into or out of a synthesized unit miss hold by up to 2.4 ps at BC, because those netlists have no hold repair, and are not a layout result. A second mixed run with the sequencer, the DMA unit and the iteration stage routed gives, between the sequencer and the DMA unit, hold of at least +98.7 ps at WC and +17.8 ps at BC and setup of at least +1,148.4 ps at WC and +1,583.6 ps at BC. A third mixed run with the passing layouts of the DMA and warp units routed gives, between those two units, hold of at least +112.4 ps at WC and +25.4 ps at BC and setup of at least +1,276.4 ps at WC and +1,637.2 ps at BC; its paths into or out of a synthesized unit miss hold by up to 2.35 ps at BC, for the reason above. The routed netlists of the other units were not kept, so the three mixed runs cover different routed units, and no run has had every unit routed. |
| Release 1.0 | Not tagged, because `make pnr` does not pass for every unit of the reduced build: the gradient unit misses hold at BC by 1.66 ps and the iteration stage by 0.73 ps, each after its two layouts (Layout, below). Every other unit of the reduced build passes. |
| Layout | `make pnr` passes on the current RTL and constraint file for the pyramid unit, the router, the rest of the iteration unit, the register unit, the sequencer, the DMA unit and the warp unit (microarchitecture, section 7.4). The gradient unit fails: after its second finished layout it misses hold at BC by 1.66 ps (TNS -2.82 ps) on one path into a line RAM macro, whose clock pin gets the clock later than the flop that feeds it. That is its best figure; the earlier layout on a separate macro clock tree missed by 3.5 ps. After these two layouts no third was made; the fixes left are a flop beside the macro for its inputs or a tree that balances the macro pins against their feeding flops. The iteration stage fails: its second layout misses hold at BC by 0.73 ps (TNS -0.73 ps) on one path into a row RAM macro, its best figure. Its first layout missed by 2.69 ps because extraction after detailed routing took 7.7 ps from the 5 ps margin of the hold repair; with a 15 ps margin, the extraction took 15.7 ps from the worst path of the second. No third layout was made; a hold repair on the extracted parasitics after detailed routing is the fix left. The DMA unit passes on its second layout (WC +488.2/+29.8 ps, BC +656.2/+3.3 ps setup/hold), after its first missed hold at BC by 13.76 ps into a register-file macro whose clock pin hung from a sixth-level clock buffer through a long wire; the second used clock sink clusters of at most 10 sinks within 20 um and a 10 ps hold margin, in a block of the flow configuration that only the DMA and warp units read. Its detailed routing peaked at 20.6 GB with six threads, so it fits the build machine alone and is not split. The warp unit passes on its first layout of the current RTL (WC +404.7/+27.5 ps, BC +1018.7/+2.0 ps setup/hold), made with the same block; its detailed routing peaked at 18.7 GB with seven threads, so it cannot run beside other layouts on the 23 GB build machine. That block was not tried on the gradient unit or the iteration stage, which had already had their two layouts. Nine of the warp unit's 58 macro clock pins still hang from tree buffers up to 56.4 um away (microarchitecture, section 7.4); its layout passes, but those pins keep the estimate error that caused the DMA unit's first miss. The gate-level job ran on the synthesized 320/2/1 netlist, not on a routed one. |
| CI time | The last `.ci/run`, on a clean clone with an empty HOME of commit 5534068 (after which only the documents changed), passed in 26.0 min on the 8-core build machine, beside a `make gate` run for its first 14 min and no layout: lint 30 s, elab 50 s, test 847 s (366 passed, 0 failed; 42 model builds of 2,634 s and 366 runs of 3,203 s summed over eight workers), coverage 10 s (31 passed; lines 98.97 %, branch arms 99.09 %), formal 315 s (13 passed) and mutants 289 s (30 passed). Lint, elab and test took 15.5 min and miss their ten-minute aim. Coverage, formal and mutants took 10.2 min together, inside their half-hour aim on this machine. An earlier run on the same RTL and testbench, pinned to two cores (`taskset`, so `nproc` gave 2) while unit layouts ran on the other six, passed in 50.5 min: lint 24 s, elab 53 s, test 1,859 s (366 passed), coverage 11 s, formal 382 s and mutants 700 s, inside the two hours allowed on a 2-core machine. |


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
                    | pyramid  |  | I2 cache, |  | C, 1/D    |  | stages, head of   |
                    |          |  | bilinear  |  | (recip)   |  | later passes      |
                    +----------+  +-----------+  +-----------+  +-------------------+
```

## Features

The features below are built and exercised by the tests named in the
verification plan.

| Feature | State |
|---|---|
| Bit-exact integer algorithm (doc/algorithm.rst), result independent of NUM_STAGES, MAX_WIDTH, latency and back-pressure | built, checked word for word against the model |
| Pyramid of the new frame, PYR_LEVELS 1 to 4, pyramid-only jobs | built |
| Coarse flow upsampling, warp through a tiled 8-slot read cache | built |
| Gradients, constant term, table-plus-Newton reciprocal, 64-bit invariant record | built |
| NUM_STAGES 2, 4 or 8 Jacobi stages, ordered-dither rounding, bypassed stages held still | built |
| AXI4 manager: 2-D strided streams, 8 reads and 8 writes outstanding, window check in 33 bits | built |
| Four-entry descriptor queue, five-entry completion FIFO, interrupts, abort, failure hold | built |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, `rtl/sgof.f` lists the whole design with its bound checkers |
| doc/ | interface datasheet, algorithm and error budget, microarchitecture, verification plan, design review |
| dv/model/ | bit-exact NumPy model, float64 model, scenes and case generator |
| dv/unit/, dv/tb/ | unit testbenches and the top-level testbench |
| dv/formal/ | SymbiYosys proofs of the stage array |
| dv/mutants/ | mutant table of deliberate test bugs, each applied only to a copy of the RTL, and its scripts |
| syn/ | OpenROAD flow configuration and SDC for ASAP7 |
| sw/ | register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
Icarus Verilog, Verible, Python 3 with NumPy and SciPy, and the
OpenROAD flow scripts for ASAP7 in `FLOW_HOME`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the four shipped builds (1280/8/3, 320/2/1, 1920/4/4, 320/4/2); waivers with reasons are in `rtl/lint/waivers.vlt` and the Makefile |
| `make test` | model self-checks and accuracy, every unit testbench and the top-level tests |
| `make elab` | Yosys elaboration of the four builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table, each fault on its own copy against its unit's tests |
| `make perf` | the 1280x800 target tests |
| `make formal` | SymbiYosys proofs of the stage array and their simulation twins |
| `make synth` | synthesis of the default build (1280/8/3) and slow-corner timing of its netlist |
| `make pnr` | the stock OpenROAD flow on the reduced build (MAX_WIDTH 320, NUM_STAGES 2, PYR_LEVELS 3) from the same config and SDC, because the full build is far past 40,000 cells |

The test command of CI is `.ci/run`, which installs the Python packages,
checks the tools and runs `make lint`, `make elab`, `make test` and
`make mutants`.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Met | Make target |
|---|---|---|---|---|
| Cycles per frame pair, 1280x800, 3 levels, 16 iterations, 100-cycle read latency, translation | 6.5 M | 3.80 M | yes | `make perf` (perf_translate) |
| Cycles per frame pair, same, 4-degree rotation | 6.5 M | 8.04 M | no | `make perf` (perf_rotate_4deg) |
| DRAM bytes per level-0 pixel, 16 iterations, translation | 48 | 41.94 | yes | `make perf` (perf_translate) |
| DRAM bytes per level-0 pixel, 16 iterations, 4-degree rotation | 48 | 51.26 | no | `make perf` (perf_rotate_4deg) |
| DRAM bytes per level-0 pixel, 8 iterations, translation | 14 | 10.44 | yes | `make perf` (perf_bytes_8_iters) |
| Mean endpoint error against float64, fixed scenes | 0.03 px | 0.0089 to 0.0095 px | yes | `make test` (model_accuracy) |
| Maximum endpoint error against float64, fixed scenes | 0.25 px | 0.56 to 1.08 px | no | `make test` (model_accuracy) |
| Read rates of the DMA at 100-cycle latency, later-pass mix | | 1.000 and 0.998 elements per clock | | `make test` (later_pass_rate) |
| Warp unit alone, 4-degree rotation field, 1280x800, 100-cycle fills | | 1.034 cycles per pixel | | `make test` (warp_rotate_cycles) |
| Setup slack at the slow corner, default build, after synthesis (no wires, ideal clock) | 0 ps | +62.2 ps | yes | `make synth` |
| Cells and RAM macros, default build | | 461,929 cells, 107 macros | | `make synth` |

The three `make perf` jobs also match the model word for word at 1280x800.
These perf figures were measured with the simulation models built without
C++ optimization (`--opt=-O0`), which changes no cycle or byte count. The
worst synthesized path runs from the warp sample positions through the cache
tag stage into the latency FIFO pointer.

## Known issues

The list below holds every test that fails, every target missed and every
check not yet run. A listed failing test still runs in `make test` and is
reported there, but does not fail CI (`dv/known_issues.txt`).

| Item | State and reason |
|---|---|
| Cycles and traffic on the 4-degree rotation | Missed: 8.04 M cycles against 6.5 M and 51.26 bytes per level-0 pixel against 48 (`perf_rotate_4deg`, `make perf`). The warp unit alone reaches 1.034 cycles per pixel on a smooth 4-degree rotation field, so the extra cycles and cache fills come from the initial flow the engine forms on this scene, whose motion (up to about 50 px at the corners) is far beyond the capture range of three levels. One attempt so far; the cause is not yet confirmed. |
| Maximum endpoint error | Missed: 0.56 to 1.08 px against 0.25 px on the four fixed scenes (`model_accuracy`, listed). The pixels over the target lie within 8 px of the frame border, where the warp leaves the frame. There the float64 algorithm turns the rounding of the 8-bit pyramid levels into errors of 0.5 to 1 px. Guard bits between the stages, round half up and more fractional bits of I2w were each tried in the model and each still misses. Fractional bits in the stored pyramid levels would change the pyramid buffer format and are not built. Without an 8 px border the maximum is 0.06 to 0.13 px. |
| Mutant survivors | M19 (a wider argument of a sequencer function) and M25 (one loop turn past the end of the DMA error slots) survive their units' tests and are listed in the mutant table as known issues, which do not fail `make mutants`. Both change only values that the design never reaches, and neither has an equivalence proof yet. M02 and M09 are waived with their reasons in the table, and M28 is proved equivalent by eqy. |
| DMA `all_with_fill` | Listed failing unit test: read channel 1 falls to about 0.9 element per clock when line fills share the eight read slots with the later-pass mix. The pass schedule never runs fills in a later pass. |
| Formal proofs | `make formal` fails: the unbounded proofs (abc pdr) of raster order and stage windows on sgof_iter did not finish in 300 s, and the bounded proofs pass only to depth 48 and 24, which does not reach stage 1 or the end of a pass. Not part of CI yet. |
| Layout | `make pnr` was not run, so routing, DRC, hold and the gate-level Icarus check of the netlist are not shown. |
| Coverage | The coverage target of the requirements is not built yet. |
| Idle enables | Bound checkers hold every unit's handshakes and valid outputs low outside its pass, and the stage RAM enables low without a valid beat. The RAM enables and multiplier operand enables inside the pyramid, warp and gradient units are not asserted by name in idle gaps. |
| Narrow-level rate | `cycles_64x64_three_levels` reports the cycle count of a 64x64 three-level job but checks no limit against the stated rate for rows under 256 bytes. |
| Top-level gaps | No top-level test yet injects errors in a later pass, pushes in the cycle a job starts with a full queue, or sets and clears an interrupt cause in one cycle. |
| Pyramid input rate | A pyramid stage spends one or two extra slots per row, so level 0 is taken at slightly under one pixel per clock. |
| CI time | `.ci/run` took about 12 minutes for lint, elab and test on an 8-core machine, plus the mutant run, in which mutant M24 alone needs about 15 minutes before the control testbench watchdog ends it. The aim is ten minutes in all. |

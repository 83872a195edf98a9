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
| dv/mutants/ | mutant table and scripts |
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
| `make synth` | synthesis of the default build and slow-corner timing |

The test command of CI is `.ci/run`, which installs the Python packages,
checks the tools and runs `make lint`, `make elab`, `make test` and
`make mutants`.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Target met | Make target |
|---|---|---|---|---|
| Mean endpoint error against float64, fixed scenes | 0.03 px | 0.0089 to 0.0095 px | yes | `make test` (model_accuracy) |
| Maximum endpoint error against float64, fixed scenes | 0.25 px | 0.56 to 1.08 px | no | `make test` (model_accuracy) |
| Read rates of the DMA at 100-cycle latency, later-pass mix | 1 element per clock | 1.000 and 0.998 | yes | `make test` (later_pass_rate) |
| Warp cache, 4-degree rotation, 1280x800, 100-cycle fills | | 1.034 cycles per pixel | | `make test` (warp_rotate_cycles) |
| Slow-corner setup slack of the synthesized default build | 0 ps | see below | | `make synth` |

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER

# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

SGOF_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SGOF_MAX_WIDTH   ?= 1280
SGOF_NUM_STAGES  ?= 8
SGOF_PYR_LEVELS  ?= 3
SGOF_UNIT        ?=

export PLATFORM = asap7
SGOF_BUILD_NAME = w$(SGOF_MAX_WIDTH)_s$(SGOF_NUM_STAGES)_l$(SGOF_PYR_LEVELS)

# Whole design, or one unit behind its flat-port wrapper
ifeq ($(SGOF_UNIT),)
export DESIGN_NAME     = sgof_top
export DESIGN_NICKNAME = sgof_$(SGOF_BUILD_NAME)
SGOF_WRAPPER =
else
export DESIGN_NAME     = sgof_$(SGOF_UNIT)_flat
export DESIGN_NICKNAME = sgof_$(SGOF_UNIT)_$(SGOF_BUILD_NAME)
SGOF_WRAPPER = syn/units/sgof_$(SGOF_UNIT)_flat.sv
endif

export VERILOG_FILES = $(addprefix $(SGOF_ROOT)/,$(shell $(SGOF_ROOT)/syn/files.sh) $(SGOF_WRAPPER))
export VERILOG_TOP_PARAMS = MAX_WIDTH $(SGOF_MAX_WIDTH) NUM_STAGES $(SGOF_NUM_STAGES) PYR_LEVELS $(SGOF_PYR_LEVELS)
export VERILOG_DEFINES = -D SGOF_MACROS
export SDC_FILE = $(SGOF_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# RAM macros behind the wrappers
ASAP7_MACROS = fakeram7_2048x39 fakeram_512x8 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
               fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x21 fakeram_64x22 \
               fakeram_64x20 fakeram_32x46 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(ASAP7_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ASAP7_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40

# The router unit has more ports than a 40 % die has pin slots on its edge
ifeq ($(SGOF_UNIT),route)
export CORE_UTILIZATION = 8
endif

# The 869 ports of the rest of the iteration unit fill 91 % of the pin slots
# of a 40 % die
ifeq ($(SGOF_UNIT),iter_rest)
export CORE_UTILIZATION = 20
endif

# The pyramid unit is mostly line RAM macros, whose halos do not fit a 40 % die
ifeq ($(SGOF_UNIT),pyr)
export CORE_UTILIZATION = 25
endif

# Hold is repaired with a margin, because extraction after detailed routing
# can move the fast-corner hold slack below zero. A 20 ps margin runs into the
# buffer limit on the input paths of the register unit.
export HOLD_SLACK_MARGIN = 5

export PLACE_DENSITY    = 0.55

# One clock tree for macros and registers. The fakeram macros carry no
# insertion delay, and a separate macro tree balanced at WC ends in long
# wires, so at BC the line RAMs got the clock up to 25 ps after the flops
# that feed them.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

# Macros are 8 um apart, and rows end 4 um left and right of a macro, so that
# no cell goes into a channel between two macros side by side. The grid keeps
# its straps 2 um from every macro, so such a channel could hold a row piece
# that no ground strap crosses, and the macro placer's halo keeps out global
# placement only. Channels above and below a macro keep their rows for CTS.
export MACRO_PLACE_HALO  = 4 4
export MACRO_ROWS_HALO_X = 4

# The DMA and warp units hold 23 and 56 RAM macros. With the sink
# clusters of the CTS defaults their clock pins hung from tree buffers up to
# 48 um (DMA) and 61 um (warp) away, and at BC a macro got the clock up to
# 125 ps after the flop that feeds it; the extraction after detailed routing
# took 18.8 ps from the hold slack of such a path in the DMA unit. Clusters of
# at most 10 sinks within 20 um put a leaf buffer beside most macros (DMA: all
# within 13 um; warp: 49 of 58 clock pins), and the wider hold margin covers
# the rest of the gap between estimate and extraction. A 15 ps margin runs
# into the buffer limit of the DMA unit. The gradient unit and the iteration
# stage missed hold at BC into a line RAM macro with the defaults (1.66 ps and,
# with a 15 ps margin of their own, 0.73 ps), so they read the block too. The
# other units were laid out without it and do not read it.
ifneq ($(filter $(SGOF_UNIT),dma warp grad iter_stage),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
                  -sink_clustering_max_diameter 20 -sink_clustering_size 10
export HOLD_SLACK_MARGIN = 10
endif

# With the block above the gradient unit and the iteration stage still missed
# BC hold into a line RAM macro by 2.5 and 1.8 ps, because the extraction
# after detailed routing took more than the 10 ps margin from estimates that
# had met it, and the pyramid unit's layout of its current RTL missed by
# 4.6 ps the same way. The sequencer's layout of its current RTL missed BC
# hold by 0.31 ps between two of its flops, with no macro. These units repair
# hold once more after detailed routing, on the extracted parasitics. Only
# they read the block.
ifneq ($(filter $(SGOF_UNIT),pyr seq grad iter_stage),)
export POST_DETAIL_ROUTE_TCL         = $(SGOF_ROOT)/syn/post_route_hold.tcl
export SGOF_POST_ROUTE_HOLD_MARGIN   = 5
endif

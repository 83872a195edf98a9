# =============================================================================
# Makefile : lint, test, elab, mutants, synth and pnr
# =============================================================================

SHELL  := /bin/bash
JOBS   ?= $(shell nproc)
PYTHON ?= python3

UNIT_LISTS := $(sort $(wildcard dv/unit/*/tests.txt))
TOP_LIST   := $(wildcard dv/tb/tests.txt)
MODEL_LIST := $(wildcard dv/model/tests.txt)
PERF_LIST  := $(wildcard dv/tb/tests_perf.txt)

# Stereo engine lists
SGM_LISTS      := $(wildcard dv/model/sgm/tests.txt) $(sort $(wildcard dv/sgm/unit/*/tests.txt)) \
                  $(wildcard dv/sgm/tb/tests.txt)
SGM_PERF_LIST  := $(wildcard dv/sgm/tb/tests_perf.txt)

# Shipped builds: MAX_WIDTH NUM_STAGES PYR_LEVELS
BUILDS := 1280:8:3 320:2:1 1920:4:4 320:4:2

# Shipped stereo builds: MAX_WIDTH MAX_DISP
SGM_BUILDS := 1280:128 320:64 640:64 1920:128

# slang waivers: default branches stay in full case statements so that an
# unreachable encoding still decodes to a known value, and explicit width
# casts mark every width change at a parameterized boundary.
SLANG_WAIVERS := -Wno-case-redundant-default -Wno-useless-cast

.PHONY: all lint test perf elab coverage mutants formal formal_long synth pnr top_sta gate format clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@set -e; for build in $(BUILDS); do \
	  IFS=: read width stages levels <<< "$$build"; \
	  echo "lint: verilator MAX_WIDTH=$$width NUM_STAGES=$$stages PYR_LEVELS=$$levels"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/sgof.f --top-module sgof_top \
	    -GMAX_WIDTH=$$width -GNUM_STAGES=$$stages -GPYR_LEVELS=$$levels; \
	  echo "lint: slang MAX_WIDTH=$$width NUM_STAGES=$$stages PYR_LEVELS=$$levels"; \
	  slang -Wextra -Werror $(SLANG_WAIVERS) --top sgof_top -f rtl/sgof.f -G MAX_WIDTH=$$width \
	    -G NUM_STAGES=$$stages -G PYR_LEVELS=$$levels -q; \
	done
	@set -e; for build in $(SGM_BUILDS); do \
	  IFS=: read width disp <<< "$$build"; \
	  echo "lint: verilator sgof_sgm_top MAX_WIDTH=$$width MAX_DISP=$$disp"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/sgm.f --top-module sgof_sgm_top \
	    -GMAX_WIDTH=$$width -GMAX_DISP=$$disp; \
	  echo "lint: slang sgof_sgm_top MAX_WIDTH=$$width MAX_DISP=$$disp"; \
	  slang -Wextra -Werror $(SLANG_WAIVERS) --top sgof_sgm_top -f rtl/sgm.f -G MAX_WIDTH=$$width \
	    -G MAX_DISP=$$disp -q; \
	done
	@echo "lint: passed"

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --opt=-O0 --coverage $(MODEL_LIST) $(UNIT_LISTS) $(TOP_LIST) $(SGM_LISTS)

perf:
	$(PYTHON) dv/run_tests.py -j 2 --opt=-O0 --label perf $(PERF_LIST) $(SGM_PERF_LIST)

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab:
	@set -e; for build in $(BUILDS); do \
	  IFS=: read width stages levels <<< "$$build"; \
	  echo "elab: MAX_WIDTH=$$width NUM_STAGES=$$stages PYR_LEVELS=$$levels"; \
	  SGOF_PARAMS="-G MAX_WIDTH=$$width -G NUM_STAGES=$$stages -G PYR_LEVELS=$$levels" \
	    SGOF_DUMP=build/elab_$${width}_$${stages}_$${levels}.il \
	    TMPDIR=/tmp yosys -q -c syn/elab.tcl > build/elab_$${width}_$${stages}_$${levels}.log 2>&1 \
	    || { tail -40 build/elab_$${width}_$${stages}_$${levels}.log; exit 1; }; \
	done
	@set -e; for build in $(SGM_BUILDS); do \
	  IFS=: read width disp <<< "$$build"; \
	  echo "elab: sgof_sgm_top MAX_WIDTH=$$width MAX_DISP=$$disp"; \
	  SGOF_TOP=sgof_sgm_top SGOF_LIST=rtl/sgm.f SGOF_PARAMS="-G MAX_WIDTH=$$width -G MAX_DISP=$$disp" \
	    SGOF_DUMP=build/elab_sgm_$${width}_$${disp}.il \
	    TMPDIR=/tmp yosys -q -c syn/elab.tcl > build/elab_sgm_$${width}_$${disp}.log 2>&1 \
	    || { tail -40 build/elab_sgm_$${width}_$${disp}.log; exit 1; }; \
	done
	@echo "elab: passed"

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage/run_coverage.py -j $(JOBS) --opt=-O0 $(UNIT_LISTS) $(TOP_LIST)
	$(PYTHON) dv/coverage/run_coverage.py -j $(JOBS) --opt=-O0 --list rtl/sgm.f $(filter-out %/model/sgm/tests.txt,$(SGM_LISTS))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS)
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS) --table dv/mutants/sgm_mutants.tsv

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
formal:
	$(PYTHON) dv/formal/run_formal.py -j $(JOBS)

# The long stereo covers as well, outside CI
formal_long:
	$(PYTHON) dv/formal/run_formal.py -j $(JOBS) --long

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
ifeq ($(FLOW_HOME),)
flow_home_check = $(error FLOW_HOME must name the OpenROAD flow scripts)
endif

synth:
	$(flow_home_check)TMPDIR=/tmp $(MAKE) -C build/flow_full -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk SGOF_ROOT=$(CURDIR) \
	  FLOW_VARIANT=full synth
	$(PYTHON) syn/report.py synth build/flow_full full --paths build/flow_full/paths.txt
	TMPDIR=/tmp $(MAKE) -C build/flow_sgm -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/sgm_config.mk SGOF_ROOT=$(CURDIR) \
	  FLOW_VARIANT=full synth
	$(PYTHON) syn/report.py synth build/flow_sgm full --paths build/flow_sgm/paths.txt

# The reduced build is far past what routes here in one piece, so every unit is
# laid out alone behind its flat-port wrapper, one at a time. The iteration unit
# is laid out as one of its identical stages and, apart, the rest of the unit.
PNR_UNITS := regs seq route iter_stage iter_rest dma pyr warp grad
PNR_FLOW   = TMPDIR=/tmp $(MAKE) -C build/flow_small -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SGOF_ROOT=$(CURDIR) SGOF_MAX_WIDTH=320 SGOF_NUM_STAGES=2 SGOF_PYR_LEVELS=3 FLOW_VARIANT=small NUM_CORES=3

pnr:
	$(flow_home_check)set -e; for unit in $(PNR_UNITS); do \
	  $(PNR_FLOW) SGOF_UNIT=$$unit finish; \
	  $(PNR_FLOW) SGOF_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=sgof_pnr_sta; \
	done
	$(PYTHON) syn/report.py pnr build/flow_small small $(PNR_UNITS)
	$(MAKE) gate

# Assembled design: sgof_top over the unit wrappers, each unit's routed netlist
# and parasitics, an assumed wire between units, WC and BC. TOP_STA_RESULTS
# names the flow folder that holds the unit layouts. TOP_STA_STAGE=synth takes
# the synthesized unit netlists instead, with ideal wires inside the units, and
# TOP_STA_STAGE=mixed the routed netlist where a unit has one and the
# synthesized netlist elsewhere.
TOP_STA_RESULTS ?= build/flow_small
TOP_STA_STAGE   ?= final
TOP_STA_UNITS   ?= $(PNR_UNITS)
TOP_STA_WIRE_UM ?= 150
TOP_STA_PATHS   ?= 20
TOP_STA_DIR     ?= build/top_sta
FLOW_VAR         = $(MAKE) -s --no-print-directory -C $(TOP_STA_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SGOF_ROOT=$(CURDIR) SGOF_MAX_WIDTH=320 SGOF_NUM_STAGES=2 SGOF_PYR_LEVELS=3 print-$(1) | sed -n 's/^$(1): //p'

top_sta:
	$(flow_home_check)set -eo pipefail; mkdir -p $(TOP_STA_DIR); \
	  wc_libs="$$($(call FLOW_VAR,WC_LIB_FILES))"; bc_libs="$$($(call FLOW_VAR,BC_LIB_FILES))"; \
	  macro_libs="$$($(call FLOW_VAR,ADDITIONAL_LIBS))"; cell_libs="$$($(call FLOW_VAR,WC_NLDM_LIB_FILES))"; \
	  test -n "$$wc_libs" -a -n "$$bc_libs" -a -n "$$macro_libs" -a -n "$$cell_libs"; \
	  $(PYTHON) syn/top_netlist.py --units $(TOP_STA_UNITS) --params 320 2 3 --macro-libs $$macro_libs \
	    --cell-libs $$cell_libs --out $(TOP_STA_DIR); \
	  SGOF_RESULTS=$(abspath $(TOP_STA_RESULTS)) SGOF_VARIANT=small SGOF_BUILD_NAME=w320_s2_l3 \
	    SGOF_STAGE=$(TOP_STA_STAGE) SGOF_TOP_DIR=$(abspath $(TOP_STA_DIR)) SGOF_SDC=$(CURDIR)/syn/constraints.sdc \
	    SGOF_PLATFORM=$(FLOW_HOME)/platforms/asap7 SGOF_WIRE_UM=$(TOP_STA_WIRE_UM) SGOF_PATH_COUNT=$(TOP_STA_PATHS) \
	    SGOF_WC_LIBS="$$wc_libs" SGOF_BC_LIBS="$$bc_libs" \
	    sta -no_init -no_splash -exit syn/top_sta.tcl > $(TOP_STA_DIR)/top_sta.log 2>&1 \
	    || { tail -20 $(TOP_STA_DIR)/top_sta.log; exit 1; }
	$(PYTHON) syn/report.py top $(TOP_STA_DIR)/top_sta.log $(TOP_STA_STAGE)

# Gate-level check: the synthesized netlist of the one-level build (320/2/1)
# runs the smallest legal job in Icarus
gate:
	$(flow_home_check)TMPDIR=/tmp $(MAKE) -C build/flow_gate -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SGOF_ROOT=$(CURDIR) SGOF_MAX_WIDTH=320 SGOF_NUM_STAGES=2 SGOF_PYR_LEVELS=1 FLOW_VARIANT=gate synth
	dv/gate/run_gate.sh build/flow_gate/results/asap7/sgof_w320_s2_l1/gate/1_2_yosys.v build/gate

build/flow_full build/flow_small build/flow_gate build/flow_sgm:
	mkdir -p $@

synth: | build/flow_full build/flow_sgm
pnr: | build/flow_small
gate: | build/flow_gate

format:
	verible-verilog-format --inplace --column_limit 110 $$(find rtl dv -name '*.sv')

clean:
	rm -rf build

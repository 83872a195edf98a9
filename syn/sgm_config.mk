# =============================================================================
# sgm_config.mk : OpenROAD flow settings for the stereo engine
# =============================================================================

# The platform, macros, corners, constraints and placement settings are the
# flow engine's, so the stereo engine is synthesized and timed the same way.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

SGM_MAX_WIDTH ?= 1280
SGM_MAX_DISP  ?= 128

export DESIGN_NAME        = sgof_sgm_top
export DESIGN_NICKNAME    = sgof_sgm_w$(SGM_MAX_WIDTH)_d$(SGM_MAX_DISP)
export VERILOG_FILES      = $(addprefix $(SGOF_ROOT)/,$(shell $(SGOF_ROOT)/syn/files.sh rtl/sgm.f))
export VERILOG_TOP_PARAMS = MAX_WIDTH $(SGM_MAX_WIDTH) MAX_DISP $(SGM_MAX_DISP)

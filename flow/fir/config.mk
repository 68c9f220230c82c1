# OpenROAD flow set-up of the FIR core on ASAP7, at the default parameters.
# Every path is found from the folder of this file, so the copy that the layout target makes
# under the build folder runs as it stands.
FIR_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
FIR_RTL_ROOT := $(abspath $(FIR_FLOW_DIR)/../..)

export DESIGN_NAME          = fir_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use.
export VERILOG_FILES        = $(addprefix $(FIR_RTL_ROOT)/,$(filter %.v,$(file <$(FIR_RTL_ROOT)/rtl/fir/fir_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(FIR_RTL_ROOT)/rtl/fir $(FIR_RTL_ROOT)/rtl/common
export SDC_FILE             = $(FIR_FLOW_DIR)/constraint.sdc

# slang reads the Verilog. -noabc and no adder map keep the adders as carry-lookahead logic
# of ordinary cells instead of slow ripple chains of full-adder cells.
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# Closed at the slow (WC) and the fast (BC) corner; optimisation uses the slow one.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# About 1,500 flops (sample buffer, two tap banks, pipeline) and four small multipliers, with
# wide read multiplexers between them: a core at 45 % utilisation leaves them room to route.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

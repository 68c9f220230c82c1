# OpenROAD flow set-up of the biquad cascade on ASAP7, at the default parameters.
# Every path is found from the folder of this file, so a copy of the repository outside the
# tree runs as it stands. Another parameter set goes in through the flow's own variable, for
# example VERILOG_TOP_PARAMS="NSEC 8 L 8 BIN 24 BCOEFF 24 BDATA 32 BACC 64 BOUT 32".
BQ_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
BQ_RTL_ROOT := $(abspath $(BQ_FLOW_DIR)/../..)

export DESIGN_NAME          = bq_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use; it names the common cells.
export VERILOG_FILES        = $(addprefix $(BQ_RTL_ROOT)/,$(filter %.v,$(file <$(BQ_RTL_ROOT)/rtl/bq/bq_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(BQ_RTL_ROOT)/rtl/bq $(BQ_RTL_ROOT)/rtl/common
export SDC_FILE             = $(BQ_FLOW_DIR)/constraint.sdc
export VERILOG_TOP_PARAMS  ?=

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

# About 1,900 flops at the defaults (two coefficient banks, history, pipeline) around one
# engine's two partial-product multipliers, with wide coefficient and history multiplexers
# in front of them: a core at 45 % utilisation leaves them room to route.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

# OpenROAD flow set-up of the half-band decimator on ASAP7, at the default parameters.
# Every path is found from the folder of this file, so a copy of the repository outside the
# tree runs as it stands. Another parameter set goes in through the flow's own variable, for
# example VERILOG_TOP_PARAMS="NT 127 L 16 BIN 24 BCOEFF 24 BACC 56 BOUT 32".
HBD_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
HBD_RTL_ROOT := $(abspath $(HBD_FLOW_DIR)/../..)

export DESIGN_NAME          = hbd_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use; it names the common cells.
export VERILOG_FILES        = $(addprefix $(HBD_RTL_ROOT)/,$(filter %.v,$(file <$(HBD_RTL_ROOT)/rtl/hbd/hbd_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(HBD_RTL_ROOT)/rtl/hbd $(HBD_RTL_ROOT)/rtl/common
export SDC_FILE             = $(HBD_FLOW_DIR)/constraint.sdc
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

# About 1,300 flops at the defaults (even buffer, odd line, two tap banks, lanes, pipeline)
# around three 17 x 18 multipliers, with the 2L even-buffer read multiplexers in front of the
# pre-adders: a core at 45 % utilisation leaves them room to route.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

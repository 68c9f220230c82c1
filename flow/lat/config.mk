# OpenROAD flow set-up of the lattice FIR on ASAP7, at the default parameters. Another
# parameter set goes through the flow's own top-parameter variable, for example
#   VERILOG_TOP_PARAMS="M 32 E 32 BIN 24 BK 24 GUARD 8 BOUT 32" FLOW_VARIANT=m32_e32
# Every path is found from the folder of this file, so a copy outside the tree runs as it stands.
LAT_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
LAT_RTL_ROOT := $(abspath $(LAT_FLOW_DIR)/../..)

export DESIGN_NAME          = lat_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use.
export VERILOG_FILES        = $(addprefix $(LAT_RTL_ROOT)/,$(filter %.v,$(file <$(LAT_RTL_ROOT)/rtl/lat/lat_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(LAT_RTL_ROOT)/rtl/lat $(LAT_RTL_ROOT)/rtl/common
export SDC_FILE             = $(LAT_FLOW_DIR)/constraint.sdc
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

# Flops for the two coefficient banks, the g(n-1) state and the pipeline, and two multipliers
# per engine whose operand multiplexers fan in from the state and the active bank: 45 %
# utilisation leaves them room to route.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

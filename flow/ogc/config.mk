# OpenROAD flow set-up of the offset and gain correction block on ASAP7, at the default parameters.
# Every path is found from the folder of this file, so a copy of the repository made under a
# build folder runs as it stands. Another parameter set is passed as a Tcl dict of top-level
# parameters, e.g. OGC_TOP_PARAMS="NCH 8 BIN 24 BGAIN 24 BOUT 32".
OGC_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OGC_RTL_ROOT := $(abspath $(OGC_FLOW_DIR)/../..)

export DESIGN_NAME          = ogc_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use; it names the common cells too.
export VERILOG_FILES        = $(addprefix $(OGC_RTL_ROOT)/,$(filter %.v,$(file <$(OGC_RTL_ROOT)/rtl/ogc/ogc_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(OGC_RTL_ROOT)/rtl/ogc $(OGC_RTL_ROOT)/rtl/common
export SDC_FILE             = $(OGC_FLOW_DIR)/constraint.sdc

OGC_TOP_PARAMS             ?=
export VERILOG_TOP_PARAMS   = $(OGC_TOP_PARAMS)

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

# A few hundred flops (shadow and active banks, calibration sums, pipeline) around one
# multiplier: a core at 45 % utilisation leaves the multiplier and the read multiplexers room.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

# OpenROAD flow set-up of the CIC decimator on ASAP7, at the default parameters.
# Every path is found from the folder of this file, so a copy of the tree outside the
# repository runs as it stands. Another parameter set comes through the flow's
# VERILOG_TOP_PARAMS (make floorplan passes the block's flow sets that way).
CIC_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
CIC_RTL_ROOT := $(abspath $(CIC_FLOW_DIR)/../..)

export DESIGN_NAME          = cic_top
export PLATFORM             = asap7

# The RTL file list is the same one that lint and simulation use.
export VERILOG_FILES        = $(addprefix $(CIC_RTL_ROOT)/,$(filter %.v,$(file <$(CIC_RTL_ROOT)/rtl/cic/cic_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(CIC_RTL_ROOT)/rtl/cic $(CIC_RTL_ROOT)/rtl/common
export SDC_FILE             = $(CIC_FLOW_DIR)/constraint.sdc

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

# Mostly flops (per-channel integrator, comb and snapshot words) with one BREG-wide adder and
# channel multiplexer per stage: 45 % utilisation leaves the multiplexers room to route.
export CORE_UTILIZATION     = 45
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        = 0.60

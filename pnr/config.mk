# Layout of the paired 2-slot build on ASAP7

PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM         = asap7
export DESIGN_NAME      = cor_top
export DESIGN_NICKNAME  = cor_p2

# Synthesized netlist and the constraints that synthesis used
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PNR_HOME)../syn/cor_top.sdc

# TCM and I-cache macros
MACROS                  = fakeram7_2048x39 fakeram7_256x256 fakeram7_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
# The macros have one Liberty model, which both corners read.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60

# Hooks
export PRE_CTS_TCL           = $(PNR_HOME)time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)signoff.tcl

# Receiver layout settings for the OpenROAD flow

SYN_HOME := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export DESIGN_NAME = al_uwb_rx
export PLATFORM    = asap7

# Sources, unused because the flow starts from the synthesized netlist
export VERILOG_FILES = $(addprefix $(SYN_HOME)/../,$(shell cat $(SYN_HOME)/../rtl/al_uwb_rx.f))
export SDC_FILE      = $(SYN_HOME)/al_uwb_rx.sdc

# Receive buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# Repair hold with margin, as for the transmitter, because repair to zero
# slack at the slow corner's parasitics leaves the fast corner short
export HOLD_SLACK_MARGIN = 20

# Sign-off figures at both corners after extraction
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/signoff.tcl

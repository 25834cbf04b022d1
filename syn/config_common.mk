# Layout settings shared by both blocks, included after each block sets its
# design name, macros and density

SYN_HOME := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export PLATFORM = asap7

# Sources, unused because the flow starts from the synthesized netlist
export VERILOG_FILES = $(addprefix $(SYN_HOME)/../,$(shell cat $(SYN_HOME)/../rtl/$(DESIGN_NAME).f))
export SDC_FILE      = $(SYN_HOME)/$(DESIGN_NAME).sdc

# Macro views
export ADDITIONAL_LEFS = $(foreach macro,$(DESIGN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DESIGN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export MACRO_PLACE_HALO  = 2 2

# Hold repair works to zero slack at the slow corner's parasitics, which left
# the fast corner a few picoseconds short after routing, so repair with margin
export HOLD_SLACK_MARGIN = 20

# Sign-off figures at both corners after extraction
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/signoff.tcl

# Receiver layout settings for the OpenROAD flow

export DESIGN_NAME = al_uwb_rx

# Receive buffers, search chip and result memories, energy memory
DESIGN_MACROS = fakeram7_256x32 fakeram7_64x28 fakeram7_64x25

# Floorplan density
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60

include $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))/config_common.mk

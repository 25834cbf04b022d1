# Layout settings for the OpenROAD flow

export DESIGN_NAME = al_uwb_tx

# TX buffer macros
DESIGN_MACROS = fakeram7_256x32

# Floorplan density
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

include $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))/config_common.mk

# Layout settings of a reduced build on ASAP7, for the variant in PNR_VARIANT

export DESIGN_NAME = wm_mbist_$(PNR_VARIANT)
PNR_FILELIST = rtl/$(PNR_VARIANT)_reduced.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

# Parameters of the reduced build, from its parameter file
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^\([A-Z_]*\)=\(.*\)$$/\1 \2/p' $(PNR_REPO)/rtl/$(PNR_VARIANT)_reduced.params)
export DESIGN_NICKNAME = wm_mbist_$(PNR_VARIANT)_reduced

# Die sized by utilization
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Pins on two layer pairs, spread by a track
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY = 0.55

# The block's ports are timed with the driving cell and load of the constraints
export DONT_BUFFER_PORTS = 1

# Repair hold with a margin for the routed parasitics
# Without it, the feed-through paths from the S32 functional enables to the macro
# enables, which meet hold on the global route estimate, miss by up to 5 ps at the
# fast corner after detailed route, and no repair step follows the route.
export HOLD_SLACK_MARGIN = 20

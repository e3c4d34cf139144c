include $(MFL_ROOT)/syn/config.mk

export DESIGN_NAME         = mfl_$(MFL_UNIT)
export DESIGN_NICKNAME     = mfl_$(MFL_UNIT)_$(MFL_BUILD)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60

# TIMING REPAIR
export SETUP_SLACK_MARGIN  = 0
export HOLD_SLACK_MARGIN   = 0

include $(MFL_ROOT)/syn/config.mk

export DESIGN_NAME         = mfl_$(MFL_UNIT)
export DESIGN_NICKNAME     = mfl_$(MFL_UNIT)_$(MFL_BUILD)

# FLOORPLAN AND PLACEMENT
# A unit with many ports for its area gets a lower utilization, so that its
# pins fit on the die edge at the default pin spacing.
UTILIZATION_l1d_ctrl       = 30
export CORE_UTILIZATION    = $(or $(UTILIZATION_$(MFL_UNIT)),40)
export PLACE_DENSITY       = 0.60

# TIMING REPAIR
# Repair aims above zero slack to leave room for the change from estimated to
# extracted parasitics after routing. The constraints themselves are not touched.
export SETUP_SLACK_MARGIN  = 50
export HOLD_SLACK_MARGIN   = 20

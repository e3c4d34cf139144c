include $(MFL_ROOT)/syn/config.mk

export DESIGN_NAME         = mfl_$(MFL_UNIT)
export DESIGN_NICKNAME     = mfl_$(MFL_UNIT)_$(MFL_BUILD)

# FLOORPLAN AND PLACEMENT
# A unit with many ports for its area gets a lower utilization, so that its
# pins fit on the die edge at the default pin spacing.
UTILIZATION_l1d_ctrl       = 20
UTILIZATION_mshr           = 30
UTILIZATION_store_queue    = 30
export CORE_UTILIZATION    = $(or $(UTILIZATION_$(MFL_UNIT)),40)

# The L1D controller has 3,140 port bits, which at the default spacing fill
# nearly every track of its die edge. Its pins go on every other track to
# leave the router room for pin access there.
PINS_ARGS_l1d_ctrl         = -min_distance 2 -min_distance_in_tracks
export PLACE_PINS_ARGS     = $(PINS_ARGS_$(MFL_UNIT))

# The store queue's forward select and the controller's line compares are
# wide selects, placed at a lower density to leave routing room among them.
DENSITY_l1d_ctrl           = 0.45
DENSITY_store_queue        = 0.45
export PLACE_DENSITY       = $(or $(DENSITY_$(MFL_UNIT)),0.60)

# PORT BUDGETS
# The port budgets of the synthesis SDC are taken from the clock at one of the
# unit's own flops, because a neighbouring unit runs on the same clock tree.
# Taken from the ideal edge at i_clk, they would count the tree's insertion
# delay as a hold violation on every input-to-flop path.
export POST_SYNTH_TCL      = $(MFL_ROOT)/syn/pnr_ports.tcl

# TIMING REPAIR
# Repair aims above zero slack to leave room for the change from estimated to
# extracted parasitics after routing. The constraints themselves are not touched.
export SETUP_SLACK_MARGIN  = 50
export HOLD_SLACK_MARGIN   = 20

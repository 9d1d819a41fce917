# The eight action RAMs stand in one row along the bottom, the two macros of each RAM row
# facing each other across a channel that holds that row's address and data registers. The
# die is sized for the macros, because the unit has only a few thousand cells of its own, and
# kept small because the detailed router's memory grows with the die.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 215 200
export CORE_AREA = 1.08 1.08 213.92 198.92
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_action_fetch_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-175 -exclude right:0-175

# The eight link macros stand in one row along the bottom, and the die is sized for them.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 215 200
export CORE_AREA = 1.08 1.08 213.92 198.92
export MACROS_PER_ROW = 8
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-175 -exclude right:0-175

# The macro placer did not finish the mirror's 19 macros in 13 minutes, so they are placed in
# two rows of facing pairs on a die of fixed size.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 400 400
export CORE_AREA = 2 2 398 398
export MACROS_PER_ROW = 10
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

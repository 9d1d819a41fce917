# The eight link macros go in one row of facing pairs, as in the write stage.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 290 210
export CORE_AREA = 2 2 288 208
export MACROS_PER_ROW = 8
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

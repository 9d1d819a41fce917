# The macro placer did not finish the mirror's 19 macros in 13 minutes, so they are placed by
# script in two rows of five facing pairs. The die is sized for the macros and kept narrow to
# keep the register clock tree short, because on a die of 400 by 400 um it reached 1.27 ns of
# insertion, and its skew has to be bought back with hold buffers.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 266 382
export CORE_AREA = 1.08 1.08 264.92 380.92
export MACROS_PER_ROW = 10
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-340 -exclude right:0-340

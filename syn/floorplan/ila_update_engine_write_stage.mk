# The mirror's 76 macros stand in two rows of 19 columns, each column holding the four macros
# of one 39-bit slice of the mirror word as two facing pairs (parts 0 and 1 above, parts 2 and 3
# below). The macro placer did not finish the earlier 19 macros in 13 minutes, so a script places
# them. The die is the macro field and a strip along the top for the pins and the rest of the
# logic, and no larger, because the detailed router's memory grows with the die.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 993 370
export CORE_AREA = 1.08 1.08 991.92 368.92
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_write_stage_macros.tcl
export IO_CONSTRAINTS = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_write_stage_pins.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-342 -exclude right:0-342

# CTS clusters the sinks itself here, because the small clusters of the other RAM units left a
# hold violation at CTS on this die that repair could not close.

# The RAM inputs come straight from flops against the RAM's 50 ps hold time, and routing moves
# the flop clocks earlier than the RAM clocks, so hold repair is asked for 50 ps of slack. The
# margin was measured on the action fetch and the neighbour links, not on this floorplan.
export HOLD_SLACK_MARGIN = 50

# The sixteen action RAM macros stand in one row along the bottom, the two macros of each part
# facing each other across a channel that holds that part's address and data registers. The
# die is sized for the macros, because the unit has only a few thousand cells of its own, and
# kept small because the detailed router's memory grows with the die.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 422 200
export CORE_AREA = 1.08 1.08 420.92 198.92
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_action_fetch_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-175 -exclude right:0-175

# The RAM inputs come straight from flops against the RAM's 50 ps hold time, and detailed
# routing moves the flop clocks earlier than the RAM clocks, so hold repair is asked for 50 ps
# of slack.
export HOLD_SLACK_MARGIN = 50

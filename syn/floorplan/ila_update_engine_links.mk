# The eight link macros stand in one row along the bottom, and the die is sized for them.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 215 200
export CORE_AREA = 1.08 1.08 213.92 198.92
export MACROS_PER_ROW = 8
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-175 -exclude right:0-175

# Sink clustering is left off. Its leaf buffers, pushed out of the channels between the macros,
# spread the register clocks over 313 ps at the placement estimate, against 119 ps without it.
export CTS_ARGS = -repair_clock_nets

# The read registers drive the output ports without the flow's port buffers, which cost about
# 50 ps on a path whose budget is the flop's own delay and 100 ps.
export DONT_BUFFER_PORTS = 1

# The RAM inputs come straight from flops against the RAM's 50 ps hold time, and detailed
# routing moves the flop clocks earlier than the RAM clocks, so hold repair is asked for 50 ps
# of slack.
export HOLD_SLACK_MARGIN = 50

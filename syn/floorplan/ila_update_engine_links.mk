# The eight link macros stand in one row along the bottom, and the die is sized for them.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 215 200
export CORE_AREA = 1.08 1.08 213.92 198.92
export MACROS_PER_ROW = 8
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_macros.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-175 -exclude right:0-175

# The flops sit in the narrow channels between the macros, where the default clusters of up to
# 30 sinks over 50 um let a level buffer drive leaves on the far side of a macro, so clusters
# are held to 10 sinks within 20 um.
export CTS_CLUSTER_SIZE = 10
export CTS_CLUSTER_DIAMETER = 20

# The RAM inputs come straight from flops against the RAM's 50 ps hold time, and detailed
# routing moves the flop clocks earlier than the RAM clocks, so hold repair is asked for 50 ps
# of slack.
export HOLD_SLACK_MARGIN = 50

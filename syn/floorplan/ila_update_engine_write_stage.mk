# With the narrow key the mirror word has 205 bits, but the sixth 39-bit slice would hold only
# rule bits, which nothing but an assertion reads, so synthesis removes its macros. The other
# 20 stand in two rows of five columns, each column holding the four macros of one slice as two
# facing pairs (parts 0 and 1 above, parts 2 and 3 below). A script places them, because the
# macro placer is too slow on this many macros. The die is the macro field and a strip along the
# top for the pins and the rest of the logic, and no larger, because the detailed router's memory
# grows with the die. The core ends 5.6 um past the last column, so the M5 stripe pair there
# crosses the rows of that gap well inside their ends.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 269 373
export CORE_AREA = 1.08 1.08 267.92 371.92
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_write_stage_macros.tcl
export IO_CONSTRAINTS = $(PROJECT_DIR)/syn/floorplan/ila_update_engine_write_stage_pins.tcl

# no pins beside or below the macros
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-345 -exclude right:0-345

# Most flops sit in the channels between the macros. Sink clustering is left off, which spreads
# the register clocks over 163 ps at the placement estimate, against 290 ps with clusters of
# 20 sinks within 40 um.
export CTS_ARGS = -repair_clock_nets

# The flops that drive the output ports reach them without the flow's port buffers.
export DONT_BUFFER_PORTS = 1

# The RAM inputs come straight from flops against the RAM's 50 ps hold time, and routing moves
# the flop clocks earlier than the RAM clocks, so hold repair is asked for 50 ps of slack.
export HOLD_SLACK_MARGIN = 50

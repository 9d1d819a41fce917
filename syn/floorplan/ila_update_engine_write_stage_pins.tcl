# Every place on the top edge gives clk_i the same bounding box, so the pin placer can leave it
# at a corner, about 130 um further from the root of the tree in the middle of the die. It is
# held to the middle of the top edge instead.
set die [[ord::get_db_block] getDieArea]
set middle [expr {([ord::dbu_to_microns [$die xMin]] + [ord::dbu_to_microns [$die xMax]]) / 2}]
set_io_pin_constraint -pin_names clk_i \
  -region top:[expr {$middle - 10}]-[expr {$middle + 10}]

# Two flops and their port buffers fill a core of 2 um2 at the common utilization, which leaves
# detailed placement no row for the flops, so the die is set by hand.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 12 12
export CORE_AREA = 1.08 1.08 10.92 10.92

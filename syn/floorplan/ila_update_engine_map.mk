# The map's row and rule multiplexers need more routing than the common utilization of 40%
# leaves, so the map gets a larger die.
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.40

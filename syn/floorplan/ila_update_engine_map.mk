# The map's row and rule multiplexers used 42% of the global-route resources at the common
# utilization of 40%, and detailed routing still had about 16,000 violations after its first
# pass, so the map gets a larger die.
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.40

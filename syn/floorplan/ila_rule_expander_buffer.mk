# The read multiplexer gathers each output bit from strings all over the unit, so the die is
# packed tighter than the common 40% to shorten those routes.
export CORE_UTILIZATION = 70
export PLACE_DENSITY = 0.85

# The last gates of the read multiplexer drive the output ports without the flow's port buffers.
export DONT_BUFFER_PORTS = 1

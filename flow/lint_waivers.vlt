`verilator_config

// The synchronizer flops drive every asynchronous reset of the block. Reset is asserted
// asynchronously and released on the clock, so this net is both by design.
lint_off -rule SYNCASYNCNET -file "*rtl/ila_reset_sync.sv" -match "*sync_q*"

// The lookup latency is the testbenches' expected value, and no RTL unit needs it.
lint_off -rule UNUSEDPARAM -file "*rtl/ila_pkg.sv" -match "*LOOKUP_LATENCY*"

`verilator_config

// The synchronizer flops drive every asynchronous reset of the block. Reset is asserted
// asynchronously and released on the clock, so this net is both by design.
lint_off -rule SYNCASYNCNET -file "*rtl/ila_reset_sync.sv" -match "*sync_q*"

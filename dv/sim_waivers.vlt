`verilator_config

// The reset stimulus waits a random delay of at least one time unit, so no delay is ever zero.
lint_off -rule ZERODLY -file "*dv/unit/reset_sync/tb_reset_sync.sv"

// The reference bookkeeping counts in int and longint and takes the narrow fields of the design and
// the int counters into that arithmetic as they are. None of these operands is ever negative, so
// each extension keeps the value.
lint_off -rule WIDTHEXPAND -file "*dv/unit/update_engine/tb_update_engine.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/rule_expander/tb_rule_expander.sv"

// The flag 'big' is an int that holds 0 or 1 and picks the size range of a random rule.
lint_off -rule WIDTHTRUNC -file "*dv/unit/update_engine/tb_update_engine.sv" -match "*'big'*"

// The reset task clears the entry valid that the feeder drives on the clock and empties the feed,
// so the feeder keeps it low from the next edge on.
lint_off -rule MULTIDRIVEN -file "*dv/unit/update_engine/tb_update_engine.sv" -match "*'entry_valid'*"

// The start-up block holds reset for the first cycles and the clocked stimulus asserts and
// releases it later in the run.
lint_off -rule MULTIDRIVEN -file "*dv/unit/rule_expander/tb_rule_expander.sv" -match "*rst_n'*"

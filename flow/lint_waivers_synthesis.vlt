`verilator_config

// The concurrent checks are compiled out in the synthesis view, so the signals and
// parameters that feed only those checks have no reader there. The product build
// reports unused signals and parameters without this waiver.
lint_off -rule UNUSEDSIGNAL
lint_off -rule UNUSEDPARAM

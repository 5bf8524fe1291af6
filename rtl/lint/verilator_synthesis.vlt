`verilator_config

// assertions are left out of the synthesis view, so a signal that only assertions read is unused
// there; the simulation view is linted with this rule on and still finds signals nobody reads
lint_off -rule UNUSEDSIGNAL

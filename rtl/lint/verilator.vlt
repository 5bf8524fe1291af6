`verilator_config

// the package also holds constants for the testbench and the register header, so a constant
// that no module reads is expected there
lint_off -rule UNUSEDPARAM -file "*rtl/scp_pkg.sv"

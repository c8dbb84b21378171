`verilator_config

// the package also holds the burst build's register map and constants
lint_off -rule UNUSEDPARAM -file "*rtl/pcr_pkg.sv"

// fold8 keeps the low eight bits of the phase by definition
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcr_pkg.sv" -match "*'value'[9:8]*"

// disable iff in the assertion macros samples rst_ni on the clock, which reads as a
// synchronous use beside the asynchronous reset of the flops
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

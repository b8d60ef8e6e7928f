`verilator_config
// the package holds the constants and helpers of every unit, and one build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dgf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dgf_pkg.sv"

`verilator_config
// the package holds the constants and helpers of every unit, and one build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dgf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dgf_pkg.sv"
// the fetch-block index carried by dgf_ftq_if is named like the unit port that holds the interface
lint_off -rule VARHIDDEN -file "*rtl/if/dgf_ftq_if.sv"

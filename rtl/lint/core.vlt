`verilator_config
// the package holds the constants and helpers of every unit, and one build uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dgf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dgf_pkg.sv"
// the fetch-block index carried by dgf_ftq_if is named like the unit port that holds the interface
lint_off -rule VARHIDDEN -file "*rtl/if/dgf_ftq_if.sv"
// interfaces carry fields that not every consumer reads (trace ports, ids kept for the checkers)
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// dispatch takes a prefix of rename's group in the same cycle; the loop seen through the whole
// vector is not one bit by bit, and synthesis finds no combinational loop
lint_off -rule UNOPTFLAT -file "*rtl/if/dgf_rob_alloc_if.sv"

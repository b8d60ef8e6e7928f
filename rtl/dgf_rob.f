rtl/pkg/dgf_pkg.sv
rtl/if/dgf_rob_alloc_if.sv
rtl/if/dgf_complete_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_csr_access_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_buserr_if.sv
rtl/if/dgf_event_if.sv
rtl/if/dgf_trace_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/common/dgf_sync.sv
rtl/rob/dgf_rob_pkg.sv
rtl/rob/dgf_rob_array.sv
rtl/rob/dgf_rob_csr.sv
rtl/rob/dgf_rob_counters.sv
rtl/rob/dgf_rob_commit.sv
rtl/rob/dgf_rob.sv

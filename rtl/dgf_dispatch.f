rtl/pkg/dgf_pkg.sv
rtl/if/dgf_renamed_if.sv
rtl/if/dgf_dispatch_if.sv
rtl/if/dgf_rob_alloc_if.sv
rtl/if/dgf_lsq_alloc_if.sv
rtl/if/dgf_ready_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_event_if.sv
rtl/dispatch/dgf_dispatch.sv

rtl/pkg/dgf_pkg.sv
rtl/if/dgf_lsq_alloc_if.sv
rtl/if/dgf_exec_if.sv
rtl/if/dgf_wb_if.sv
rtl/if/dgf_complete_if.sv
rtl/if/dgf_wakeup_if.sv
rtl/if/dgf_dcache_if.sv
rtl/if/dgf_tlb_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_trace_if.sv
rtl/if/dgf_event_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/mmu/dgf_tlb.sv
rtl/lsu/dgf_lsu_pkg.sv
rtl/lsu/dgf_lsu_lq.sv
rtl/lsu/dgf_lsu_sq.sv
rtl/lsu/dgf_lsu_forward.sv
rtl/lsu/dgf_lsu_drain.sv
rtl/lsu/dgf_lsu_storeset.sv
rtl/lsu/dgf_lsu_load.sv
rtl/lsu/dgf_lsu_head.sv
rtl/lsu/dgf_lsu_sta.sv
rtl/lsu/dgf_lsu.sv

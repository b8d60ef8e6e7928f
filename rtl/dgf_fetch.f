rtl/pkg/dgf_pkg.sv
rtl/if/dgf_ftq_if.sv
rtl/if/dgf_predict_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_flush_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_event_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/fetch/dgf_fetch_pkg.sv
rtl/fetch/dgf_fetch_arrays.sv
rtl/fetch/dgf_fetch_ras.sv
rtl/fetch/dgf_fetch_filter.sv
rtl/fetch/dgf_fetch_records.sv
rtl/fetch/dgf_fetch_train.sv
rtl/fetch/dgf_fetch_ubtb.sv
rtl/fetch/dgf_fetch_ftq.sv
rtl/fetch/dgf_fetch_update.sv
rtl/fetch/dgf_fetch_resolve.sv
rtl/fetch/dgf_fetch.sv

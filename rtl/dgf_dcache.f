rtl/pkg/dgf_pkg.sv
rtl/if/dgf_dcache_if.sv
rtl/if/dgf_ptw_if.sv
rtl/if/dgf_mem_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_buserr_if.sv
rtl/if/dgf_event_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/dcache/dgf_dcache_pkg.sv
rtl/dcache/dgf_dcache_amo.sv
rtl/dcache/dgf_dcache_victim.sv
rtl/dcache/dgf_dcache_writeback.sv
rtl/dcache/dgf_dcache_request.sv
rtl/dcache/dgf_dcache_drain.sv
rtl/dcache/dgf_dcache_head.sv
rtl/dcache/dgf_dcache_miss.sv
rtl/dcache/dgf_dcache_prefetch.sv
rtl/dcache/dgf_dcache_tag_port.sv
rtl/dcache/dgf_dcache_lookup.sv
rtl/dcache/dgf_dcache_pipe.sv
rtl/dcache/dgf_dcache_load.sv
rtl/dcache/dgf_dcache.sv

rtl/pkg/dgf_pkg.sv
rtl/if/dgf_ftq_if.sv
rtl/if/dgf_packet_if.sv
rtl/if/dgf_mem_if.sv
rtl/if/dgf_tlb_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_event_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/common/dgf_clock_gate.sv
rtl/mmu/dgf_tlb.sv
rtl/icache/dgf_icache_pkg.sv
rtl/icache/dgf_icache_refill.sv
rtl/icache/dgf_icache.sv

rtl/pkg/dgf_pkg.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/if/dgf_tlb_if.sv
rtl/if/dgf_ptw_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_fence_if.sv
rtl/if/dgf_event_if.sv
rtl/mmu/dgf_mmu_pkg.sv
rtl/mmu/dgf_mmu_pmp_rules.sv
rtl/mmu/dgf_mmu_pmp_check.sv
rtl/mmu/dgf_mmu_walker.sv
rtl/mmu/dgf_mmu_l2tlb.sv
rtl/mmu/dgf_mmu_walk_cache.sv
rtl/mmu/dgf_mmu.sv

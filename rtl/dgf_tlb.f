rtl/pkg/dgf_pkg.sv
rtl/if/dgf_tlb_if.sv
rtl/common/dgf_clock_gate.sv
rtl/mmu/dgf_tlb.sv

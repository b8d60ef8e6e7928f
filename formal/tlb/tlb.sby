[tasks]
prove
bmc_split split
cover

[options]
prove: mode prove
prove: depth 3
bmc_split: mode bmc
bmc_split: depth 20
cover: mode cover
cover: depth 20
multiclock on

[engines]
smtbmc bitwuzla

[script]
~split: read_slang -G ENTRIES=4 -G PORTS=2 --top dgf_tlb_formal dgf_pkg.sv dgf_tlb_if.sv dgf_clock_gate.sv dgf_tlb.sv dgf_tlb_formal.sv
split: read_slang -G ENTRIES=4 -G PORTS=2 --top dgf_tlb_formal -G SPLIT=1 dgf_pkg.sv dgf_tlb_if.sv dgf_clock_gate.sv dgf_tlb.sv dgf_tlb_formal.sv
prep -top dgf_tlb_formal

[files]
rtl/pkg/dgf_pkg.sv
rtl/if/dgf_tlb_if.sv
rtl/common/dgf_clock_gate.sv
rtl/mmu/dgf_tlb.sv
formal/tlb/dgf_tlb_formal.sv

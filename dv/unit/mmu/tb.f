-f rtl/dgf_mmu.f
dv/checkers/dgf_mmu_chk.sv
dv/checkers/dgf_mmu_bind.sv
dv/unit/mmu/tb_mmu.sv

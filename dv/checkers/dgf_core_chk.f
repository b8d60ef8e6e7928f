-f dv/checkers/dgf_common_chk.f
dv/checkers/dgf_fetch_chk.sv
dv/checkers/dgf_fetch_bind.sv
dv/checkers/dgf_icache_chk.sv
dv/checkers/dgf_icache_bind.sv
dv/checkers/dgf_decode_chk.sv
dv/checkers/dgf_decode_bind.sv
dv/checkers/dgf_rename_chk.sv
dv/checkers/dgf_rename_bind.sv
dv/checkers/dgf_rename_freelist_formal_chk.sv
dv/checkers/dgf_dispatch_chk.sv
dv/checkers/dgf_dispatch_bind.sv
dv/checkers/dgf_issue_chk.sv
dv/checkers/dgf_issue_queue_chk.sv
dv/checkers/dgf_issue_bind.sv
dv/checkers/dgf_intex_chk.sv
dv/checkers/dgf_intex_bind.sv
dv/checkers/dgf_fpu_chk.sv
dv/checkers/dgf_fpu_fp1_chk.sv
dv/checkers/dgf_fpu_bind.sv
dv/checkers/dgf_lsu_chk.sv
dv/checkers/dgf_lsu_bind.sv
dv/checkers/dgf_dcache_chk.sv
dv/checkers/dgf_dcache_bind.sv
dv/checkers/dgf_mmu_chk.sv
dv/checkers/dgf_mmu_bind.sv
dv/checkers/dgf_tlb_chk.sv
dv/checkers/dgf_tlb_bind.sv
dv/checkers/dgf_tlb_formal_chk.sv
dv/checkers/dgf_l2_chk.sv
dv/checkers/dgf_l2_bind.sv
dv/checkers/dgf_l2_fill_chk.sv
dv/checkers/dgf_l2_fill_bind.sv
dv/checkers/dgf_rob_chk.sv
dv/checkers/dgf_rob_bind.sv
dv/checkers/dgf_retire_probe.sv

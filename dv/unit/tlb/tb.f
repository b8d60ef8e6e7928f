-f rtl/dgf_tlb.f
-f dv/checkers/dgf_common_chk.f
dv/checkers/dgf_tlb_chk.sv
dv/checkers/dgf_tlb_bind.sv
dv/checkers/dgf_tlb_formal_chk.sv
dv/unit/tlb/tb_tlb.sv
dv/unit/tlb/tb_tlb_progress.sv

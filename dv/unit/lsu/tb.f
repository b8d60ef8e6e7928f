-f rtl/dgf_lsu.f
dv/checkers/dgf_lsu_chk.sv
dv/checkers/dgf_lsu_bind.sv
dv/checkers/dgf_tlb_chk.sv
dv/checkers/dgf_tlb_bind.sv
dv/unit/lsu/tb_lsu.sv

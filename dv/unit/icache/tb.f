-f rtl/dgf_icache.f
dv/checkers/dgf_tlb_chk.sv
dv/checkers/dgf_tlb_bind.sv
dv/checkers/dgf_tlb_formal_chk.sv
dv/checkers/dgf_icache_chk.sv
dv/checkers/dgf_icache_bind.sv
dv/unit/icache/tb_icache.sv

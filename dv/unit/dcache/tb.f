-f rtl/dgf_dcache.f
dv/checkers/dgf_dcache_chk.sv
dv/checkers/dgf_dcache_bind.sv
dv/unit/dcache/tb_dcache.sv

-f rtl/dgf_fetch.f
dv/checkers/dgf_fetch_chk.sv
dv/checkers/dgf_fetch_bind.sv
dv/unit/fetch/tb_fetch.sv

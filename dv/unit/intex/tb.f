-f rtl/dgf_intex.f
dv/checkers/dgf_intex_chk.sv
dv/checkers/dgf_intex_bind.sv
dv/unit/intex/tb_intex.sv

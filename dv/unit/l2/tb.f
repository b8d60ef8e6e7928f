-f rtl/dgf_l2.f
dv/checkers/dgf_l2_chk.sv
dv/checkers/dgf_l2_bind.sv
dv/checkers/dgf_l2_fill_chk.sv
dv/checkers/dgf_l2_fill_bind.sv
dv/unit/l2/tb_l2.sv

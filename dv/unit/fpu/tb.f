-f rtl/dgf_fpu.f
dv/checkers/dgf_fpu_chk.sv
dv/checkers/dgf_fpu_fp1_chk.sv
dv/checkers/dgf_fpu_bind.sv
dv/unit/fpu/tb_fpu.sv

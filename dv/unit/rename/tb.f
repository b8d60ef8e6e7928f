-f rtl/dgf_rename.f
dv/checkers/dgf_rename_chk.sv
dv/checkers/dgf_rename_bind.sv
dv/checkers/dgf_rename_freelist_formal_chk.sv
dv/unit/rename/tb_rename.sv

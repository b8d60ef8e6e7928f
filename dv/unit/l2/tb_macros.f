+define+DGF_ASAP7
-f rtl/dgf_l2.f
-f rtl/common/asap7/models.f
-f dv/checkers/dgf_common_chk.f
dv/checkers/dgf_l2_chk.sv
dv/checkers/dgf_l2_bind.sv
dv/checkers/dgf_l2_fill_chk.sv
dv/checkers/dgf_l2_fill_bind.sv
dv/unit/l2/tb_l2.sv

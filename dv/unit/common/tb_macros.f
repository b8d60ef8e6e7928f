+define+DGF_ASAP7
-f rtl/dgf_common.f
-f rtl/common/asap7/models.f
-f dv/checkers/dgf_common_chk.f
dv/unit/common/tb_dgf_ram.sv

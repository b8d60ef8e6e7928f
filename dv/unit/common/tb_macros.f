+define+DGF_ASAP7
-f rtl/dgf_common.f
-f rtl/common/asap7/models.f
-f dv/checkers/dgf_common_chk.f
dv/checkers/dgf_ram_1r1w_formal_chk.sv
dv/checkers/dgf_sync_formal_chk.sv
dv/unit/common/tb_dgf_ram.sv

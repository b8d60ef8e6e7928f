-f rtl/dgf_common.f
-f dv/checkers/dgf_common_chk.f
dv/checkers/dgf_ram_1r1w_formal_chk.sv
dv/checkers/dgf_sync_formal_chk.sv
dv/unit/common/tb_dgf_fifo.sv
dv/unit/common/tb_dgf_ram.sv
dv/unit/common/tb_dgf_sync.sv

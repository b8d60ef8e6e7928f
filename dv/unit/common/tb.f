-f rtl/dgf_common.f
-f dv/checkers/dgf_common_chk.f
dv/unit/common/tb_dgf_fifo.sv
dv/unit/common/tb_dgf_ram.sv
dv/unit/common/tb_dgf_sync.sv

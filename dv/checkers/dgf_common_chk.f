dv/checkers/dgf_fifo_chk.sv
dv/checkers/dgf_ram_1p_chk.sv
dv/checkers/dgf_ram_1r1w_chk.sv
dv/checkers/dgf_sync_chk.sv
dv/checkers/dgf_clock_gate_chk.sv
dv/checkers/dgf_common_binds.sv

-f rtl/dgf_rob.f
dv/checkers/dgf_sync_chk.sv
dv/checkers/dgf_ram_1r1w_chk.sv
dv/checkers/dgf_rob_chk.sv
dv/checkers/dgf_rob_bind.sv
dv/unit/rob/tb_rob.sv

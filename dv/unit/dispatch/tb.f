-f rtl/dgf_dispatch.f
dv/checkers/dgf_dispatch_chk.sv
dv/checkers/dgf_dispatch_bind.sv
dv/unit/dispatch/tb_dispatch.sv

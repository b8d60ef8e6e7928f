dv/tb/dgf_tb_pkg.sv
dv/tb/dgf_tb_axi_mem.sv
dv/tb/dgf_tb_axi_checker.sv
dv/tb/dgf_tb_irq.sv
dv/tb/dgf_tb_commit_monitor.sv
dv/tb/tb.sv

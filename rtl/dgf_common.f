rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/common/dgf_sync.sv
rtl/common/dgf_fifo.sv

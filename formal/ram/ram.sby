[tasks]
depth6
depth8

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
depth6: read_slang -G DEPTH=6 --top dgf_ram_1r1w_formal dgf_ram_macro_pkg.sv dgf_clock_gate.sv dgf_ram_1r1w.sv dgf_ram_1r1w_formal.sv
depth8: read_slang -G DEPTH=8 --top dgf_ram_1r1w_formal dgf_ram_macro_pkg.sv dgf_clock_gate.sv dgf_ram_1r1w.sv dgf_ram_1r1w_formal.sv
prep -top dgf_ram_1r1w_formal

[files]
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_clock_gate.sv
rtl/common/dgf_ram_1r1w.sv
formal/ram/dgf_ram_1r1w_formal.sv

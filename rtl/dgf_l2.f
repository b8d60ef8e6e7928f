rtl/pkg/dgf_pkg.sv
rtl/if/dgf_mem_if.sv
rtl/if/dgf_axi_if.sv
rtl/if/dgf_buserr_if.sv
rtl/if/dgf_event_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/common/dgf_fifo.sv
rtl/l2/dgf_l2_pkg.sv
rtl/common/dgf_ram_1r1w_macro.sv
rtl/common/dgf_ram_1r1w.sv
rtl/common/dgf_clock_gate.sv
rtl/l2/dgf_l2_writer.sv
rtl/l2/dgf_l2_fill.sv
rtl/l2/dgf_l2_reader.sv
rtl/l2/dgf_l2_mshr.sv
rtl/l2/dgf_l2_banks.sv
rtl/l2/dgf_l2_respond.sv
rtl/l2/dgf_l2_pipe.sv
rtl/l2/dgf_l2.sv

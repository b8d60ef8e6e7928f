rtl/pkg/dgf_pkg.sv
rtl/if/dgf_exec_if.sv
rtl/if/dgf_wb_if.sv
rtl/if/dgf_complete_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_csr_access_if.sv
rtl/if/dgf_wakeup_if.sv
rtl/if/dgf_flush_if.sv
rtl/common/dgf_srt_digit.sv
rtl/intex/dgf_intex_adder.sv
rtl/intex/dgf_intex_prefix_adder.sv
rtl/intex/dgf_intex_compare.sv
rtl/intex/dgf_intex_alu.sv
rtl/intex/dgf_intex_branch.sv
rtl/intex/dgf_intex_mul.sv
rtl/intex/dgf_intex_div.sv
rtl/intex/dgf_intex.sv

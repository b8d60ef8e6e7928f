rtl/pkg/dgf_pkg.sv
rtl/if/dgf_exec_if.sv
rtl/if/dgf_wb_if.sv
rtl/if/dgf_complete_if.sv
rtl/if/dgf_wakeup_if.sv
rtl/if/dgf_csr_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/fpu/dgf_fpu_pkg.sv
rtl/common/dgf_srt_digit.sv
rtl/fpu/dgf_fpu_round.sv
rtl/fpu/dgf_fpu_csa_tree.sv
rtl/fpu/dgf_fpu_adder.sv
rtl/fpu/dgf_fpu_fma.sv
rtl/fpu/dgf_fpu_div.sv
rtl/fpu/dgf_fpu_fp1.sv
rtl/fpu/dgf_fpu.sv

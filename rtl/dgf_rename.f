rtl/pkg/dgf_pkg.sv
rtl/if/dgf_macro_if.sv
rtl/if/dgf_renamed_if.sv
rtl/if/dgf_ready_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/common/dgf_ram_macro_pkg.sv
rtl/common/dgf_ram_1p_macro.sv
rtl/common/dgf_ram_1p.sv
rtl/common/dgf_clock_gate.sv
rtl/rename/dgf_rename_pkg.sv
rtl/rename/dgf_rename_freelist.sv
rtl/rename/dgf_rename_map.sv
rtl/rename/dgf_rename_checkpoint.sv
rtl/rename/dgf_rename_scoreboard.sv
rtl/rename/dgf_rename_group.sv
rtl/rename/dgf_rename_output.sv
rtl/rename/dgf_rename.sv

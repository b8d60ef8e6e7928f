rtl/pkg/dgf_pkg.sv
rtl/if/dgf_dispatch_if.sv
rtl/if/dgf_ready_if.sv
rtl/if/dgf_wakeup_if.sv
rtl/if/dgf_exec_if.sv
rtl/if/dgf_wb_if.sv
rtl/if/dgf_commit_if.sv
rtl/if/dgf_branch_if.sv
rtl/if/dgf_flush_if.sv
rtl/common/dgf_clock_gate.sv
rtl/issue/dgf_issue_pkg.sv
rtl/issue/dgf_issue_regfile.sv
rtl/issue/dgf_issue_ports.sv
rtl/issue/dgf_issue_queue.sv
rtl/issue/dgf_issue_read.sv
rtl/issue/dgf_issue_slots.sv
rtl/issue/dgf_issue.sv

-f rtl/dgf_issue.f
dv/checkers/dgf_issue_chk.sv
dv/checkers/dgf_issue_queue_chk.sv
dv/checkers/dgf_issue_bind.sv
dv/unit/issue/tb_issue_queue.sv

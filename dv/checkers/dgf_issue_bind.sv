bind dgf_issue dgf_issue_chk issue_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_free (dispatch.free),
    .int_wb_valid  (int_wb_valid),
    .int_wb_pdst   (int_wb_pdst),
    .fp_wb_valid   (fp_wb_valid),
    .fp_wb_pdst    (fp_wb_pdst),
    .ex_valid_q    (ex_valid_q),
    .ex_uop_q      (ex_uop_q),
    .ex_bypass_q   (ex_bypass_q),
    .ex_port_q     (ex_port_q),
    .rf2_q         (rf2_q),
    .ex_valid_d    (ex_valid_d),
    .sel_valid     (sel_valid),
    .sel_uop       (sel_uop),
    .alubr_wake    (int_wake[WAKE_ALU0+2].valid),
    .csr_wake      (int_wake[WAKE_CSR].valid),
    .head_valid    (commit.head_valid),
    .head          (commit.head),
    .flush_valid   (flush.valid),
    .kill_mask     (kill_mask),
    .int_div_grant (int_div_grant),
    .fp_div_grant  (fp_div_grant),
    .fp_div_to_int (wakeup.fp_div_to_int)
);

bind dgf_issue_queue dgf_issue_queue_chk #(
    .PIPE   (PIPE),
    .DEPTH  (DEPTH),
    .SELECTS(SELECTS)
) queue_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_valid  (write_valid),
    .write_uop    (write_uop),
    .used         (used),
    .free         (free),
    .valid_q      (valid_q),
    .issued_q     (issued_q),
    .older_q      (older_q),
    .select_valid (select_valid),
    .select_index (select_index),
    .release_valid(release_valid),
    .release_index(release_index)
);

bind dgf_fpu dgf_fpu_chk fpu_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fp1_valid       (exec_fp1.valid),
    .fp1_fu          (exec_fp1.uop.f.fu),
    .fp1_busy        (exec_fp1.busy),
    .div_request     (wakeup.fp_div_request),
    .div_grant       (wakeup.fp_div_grant),
    .div_pdst        (wakeup.fp_div_pdst),
    .wb_fp0_valid    (wb_fp0.valid),
    .wb_fp1_valid    (wb_fp1.valid),
    .wb_fp1_int_valid(wb_fp1_int.valid),
    .done_fp0_valid  (done_fp0.valid),
    .done_fp1_valid  (done_fp1.valid),
    .int_live        (int_live),
    .pops            (pops),
    .pending_count   (pending_count)
);

bind dgf_fpu_fp1 dgf_fpu_fp1_chk fp1_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .add_valid     (add_valid_q),
    .f2f_valid     (cvt_valid_q && !cvt_q.to_int),
    .i2f_valid     (i2f_valid_q),
    .div_present   (div_present),
    .rnd_valid     (rnd_valid_q),
    .f2i_valid     (f2i_valid_q),
    .misc_fp_valid (misc_valid_q && !misc_q.int_dest),
    .misc_int_valid(misc_valid_q && misc_q.int_dest),
    .div_busy      (div_busy),
    .div_request   (div_request)
);

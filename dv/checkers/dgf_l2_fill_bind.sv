bind dgf_l2_fill dgf_l2_fill_chk fill_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .queue_push  (line_queue.push_valid),
    .queue_full  (line_queue.full),
    .start_valid (start_valid),
    .queue_mshr  (queue_mshr),
    .held        (held),
    .owed        (owed),
    .unwritten   (unwritten),
    .release_mshr(release_mshr),
    .bank_write  (bank_write),
    .banks_busy  (banks_busy),
    .cancel_valid(cancel_valid),
    .cancel_mshr (cancel_mshr)
);

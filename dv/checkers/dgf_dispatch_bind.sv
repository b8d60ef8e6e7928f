bind dgf_dispatch dgf_dispatch_chk dispatch_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .renamed_valid(renamed.valid),
    .renamed_op   (renamed.op),
    .renamed_steer(renamed.steer),
    .renamed_taken(renamed.taken),
    .queue_valid  (dispatch.valid),
    .queue_uop    (dispatch.uop),
    .queue_free   (dispatch.free),
    .rob_valid    (rob_alloc.valid),
    .rob_free     (rob_alloc.free),
    .kill         (kill),
    .slots        (events.slots)
);

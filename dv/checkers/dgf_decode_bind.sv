bind dgf_decode dgf_decode_chk u_decode_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .packet_valid  (packet.valid),
    .packet_ready  (packet.ready),
    .macro_valid   (macro.valid),
    .macro_ready   (macro.ready),
    .macro_op      (macro.op),
    .record_valid  (predict.record_valid),
    .record_ready  (predict.record_ready),
    .redirect_valid(predict.redirect_valid),
    .kill          (kill),
    .buffer_present(u_align.buffer_present)
);

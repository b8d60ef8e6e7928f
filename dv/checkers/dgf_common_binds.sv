bind dgf_fifo dgf_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .full      (full),
    .empty     (empty)
);

bind dgf_ram_1p dgf_ram_1p_chk #(
    .DEPTH(DEPTH)
) ram_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind dgf_ram_1r1w dgf_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) ram_checker (
    .clk       (clk),
    .read_en   (read_en),
    .read_addr (read_addr),
    .write_en  (write_en),
    .write_addr(write_addr)
);

bind dgf_sync dgf_sync_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) sync_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d),
    .q    (q)
);

bind dgf_clock_gate dgf_clock_gate_chk gate_checker (
    .clk        (clk),
    .enable     (enable),
    .test_enable(test_enable)
);

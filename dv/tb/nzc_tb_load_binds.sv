bind nzc_buf nzc_tb_load_cover load_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .buf_sched_ready(buf_sched_ready),
    .buf_sched_age  (buf_sched_age)
);

bind nzc_ctx nzc_tb_swap_check swap_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .engine_ctx_req_valid(engine_ctx_req_valid),
    .ctx_engine_req_ready(ctx_engine_req_ready)
);

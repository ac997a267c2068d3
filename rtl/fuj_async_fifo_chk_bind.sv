bind fuj_async_fifo fuj_async_fifo_chk #(
    .ADDR_W(ADDR_W)
) u_fifo_chk (
    .clk_wr(clk_wr),
    .clk_rd(clk_rd),
    .af_wr_rst_n(af_wr_rst_n),
    .af_rd_rst_n(af_rd_rst_n),
    .af_wr_valid_i(af_wr_valid_i),
    .af_wr_ready_o(af_wr_ready_o),
    .af_wr_open(af_wr_open),
    .af_wr_bin_q(af_wr_bin_q),
    .af_wr_gray_q(af_wr_gray_q),
    .af_rd_live_q(af_rd_live_q),
    .af_rd_pop(af_rd_pop),
    .af_rd_bin_q(af_rd_bin_q),
    .af_rd_gray_q(af_rd_gray_q),
    .af_rd_valid_o(af_rd_valid_o)
);

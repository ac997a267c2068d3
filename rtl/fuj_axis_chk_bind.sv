bind fuj_chain fuj_axis_chk #(
    .DATA_W(64)
) u_s_axis_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata)
);

bind fuj_chain fuj_axis_chk #(
    .DATA_W(64)
) u_m_axis_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata(m_axis_tdata)
);

bind fuj_chain fuj_chain_chk #(
    .BEAT_W(64)
) u_chain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adv(ch_adv_q),
    .s_axis_tready(s_axis_tready),
    .head_valid(ch_head_valid_q),
    .tail_valid(ch_tail_valid_q),
    .push(ch_push),
    .push_data(ch_fp_beat),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata)
);

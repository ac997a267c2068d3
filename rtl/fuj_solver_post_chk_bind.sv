bind fuj_solver_post fuj_solver_post_chk u_solver_post_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pp_zero_q2(pp_zero_q2),
    .pp_re_q2(pp_re_q2),
    .pp_im_q2(pp_im_q2),
    .pp_m_re(pp_m_re),
    .pp_m_im(pp_m_im)
);

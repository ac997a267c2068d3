bind fuj_solver fuj_solver_chk u_solver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_clear(slot_clear),
    .sv_start(sv_start),
    .sv_chain(sv_chain),
    .sv_sb(sv_sb),
    .sv_done(sv_done),
    .sv_outcome(sv_outcome),
    .coef_wr_valid(coef_wr_valid),
    .coef_wr_chain(coef_wr_chain),
    .coef_wr_sb(coef_wr_sb),
    .coef_wr_idx(coef_wr_idx),
    .coef_wr_data(coef_wr_data)
);

bind fuj_farrow fuj_farrow_chk u_farrow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_clear(slot_clear),
    .fa_valid_i(fa_valid_i),
    .fa_ready_o(fa_ready_o),
    .fa_phi_i(fa_phi_i),
    .fa_err_i(fa_err_i),
    .fa_last_i(fa_last_i),
    .fa_valid_o(fa_valid_o),
    .fa_ready_i(fa_ready_i),
    .fa_phi_o(fa_phi_o),
    .fa_err_o(fa_err_o),
    .fa_last_o(fa_last_o)
);

bind fuj_coef_bank fuj_coef_bank_chk #(
    .FIFTH_EN(FIFTH_EN),
    .CHAIN_ID(CHAIN_ID),
    .CFR_LAT (CFR_LAT)
) u_coef_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cb_adv_i(cb_adv_i),
    .cb_even_i(cb_even_i),
    .cb_sw_wr_i(cb_sw_wr_i),
    .cb_sw_sb_i(cb_sw_sb_i),
    .cb_sw_bank_i(cb_sw_bank_i),
    .cb_sw_idx_i(cb_sw_idx_i),
    .cb_sw_data_i(cb_sw_data_i),
    .cb_bus_valid_i(cb_bus_valid_i),
    .cb_bus_chain_i(cb_bus_chain_i),
    .cb_bus_sb_i(cb_bus_sb_i),
    .cb_bus_idx_i(cb_bus_idx_i),
    .cb_bus_data_i(cb_bus_data_i),
    .cb_sw_swap_i(cb_sw_swap_i),
    .cb_hw_swap_i(cb_hw_swap_i),
    .cb_rollback_i(cb_rollback_i),
    .cb_reconfig_i(cb_reconfig_i),
    .cb_bank0_o(cb_bank0_o),
    .cb_bank1_o(cb_bank1_o),
    .cb_sel_o(cb_sel_o),
    .cb_flip_pend_o(cb_flip_pend_o)
);

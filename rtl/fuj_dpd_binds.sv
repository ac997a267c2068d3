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

bind fuj_regs fuj_regs_chk #(
    .N_CHAIN (N_CHAIN),
    .FIFTH_EN(FIFTH_EN)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .rg_commit_pend_o(rg_commit_pend_o),
    .rg_commit_done_i(rg_commit_done_i),
    .rg_coef_wr_o(rg_coef_wr_o),
    .rg_coef_sb_o(rg_coef_sb_o),
    .rg_coef_bank_o(rg_coef_bank_o),
    .rg_coef_idx_o(rg_coef_idx_o),
    .rg_swap_o(rg_swap_o),
    .rg_flip_pend_i(rg_flip_pend_i),
    .rg_bank_sel_i(rg_bank_sel_i),
    .rg_adapt_active_i(rg_adapt_active_i),
    .rg_sw_touch_o(rg_sw_touch_o),
    .rg_irq_o(rg_irq_o),
    .rg_quar_release_o(rg_quar_release_o),
    .rg_frame_commit_pend_o(rg_frame_commit_pend_o),
    .rg_frame_commit_done_i(rg_frame_commit_done_i)
);

bind fuj_dpd_top fuj_adapt_chk #(
    .N_CHAIN(N_CHAIN)
) u_adapt_chk (
    .clk(clk_dp),
    .rst_n(rst_dp_sync_n),
    .slot_clear(sc_slot_clear),
    .owner_valid(sc_owner_valid),
    .owner_chain(sc_owner_chain),
    .owner_sb(sc_owner_sb),
    .obs_edge(sc_obs_edge),
    .orx_retune(orx_retune),
    .orx_chain(orx_chain),
    .cap_start(sc_cap_start),
    .cap_done(sc_cap_done),
    .cap_outcome(sc_cap_outcome),
    .ref_end(u_adapt.cp_ref_end),
    .al_start(sc_al_start),
    .al_done(sc_al_done),
    .ca_start(sc_ca_start),
    .ca_done(sc_ca_done),
    .sv_start(sc_sv_start),
    .sv_done(sc_sv_done),
    .hw_wr_en(sc_hw_wr_en),
    .sv_wr_valid(sv_wr_valid),
    .coef_wr_valid(coef_wr_valid),
    .coef_wr_chain(coef_wr_chain),
    .coef_wr_sb(coef_wr_sb),
    .adv(s_axis_tready),
    .stall(rg_stall_evt),
    .tap_valid(ch_valid),
    .reconfig(ch_reconfig)
);

bind fuj_sched fuj_sched_chk #(
    .N_CHAIN(N_CHAIN),
    .FRAME_SLOTS(FRAME_SLOTS),
    .FIFTH_EN(FIFTH_EN),
    .SLOT_LEN_RESET(SLOT_LEN_RESET)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_end(sf_slot_end),
    .slot_clear(sc_slot_clear_o),
    .slot_idx(sc_slot_idx_o),
    .owner_valid(sc_owner_valid_o),
    .owner_chain(sc_owner_chain_o),
    .mode_i(sc_mode_i),
    .frame_len_i(sc_frame_len_i),
    .slot_len_i(sc_slot_len_i),
    .frame_table_i(sc_frame_table_i),
    .commit_done(sc_frame_commit_done_o),
    .adapt_active(sc_adapt_active_o),
    .sb_en_i(sc_sb_en_i),
    .orx_retune(sc_orx_retune_o),
    .orx_chain(sc_orx_chain_o),
    .cap_start(sc_cap_start_o),
    .cap_done(sc_cap_done_i),
    .cap_outcome(sc_cap_outcome_i),
    .al_start(sc_al_start_o),
    .al_done(sc_al_done_i),
    .al_outcome(sc_al_outcome_i),
    .ca_start(sc_ca_start_o),
    .ca_done(sc_ca_done_i),
    .ca_outcome(sc_ca_outcome_i),
    .sv_start(sc_sv_start_o),
    .hw_wr_en(sc_hw_wr_en_o),
    .hw_swap(sc_hw_swap_o),
    .rollback(sc_rollback_o)
);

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

bind fuj_capture fuj_capture_chk #(
    .N_CHAIN(N_CHAIN)
) u_capture_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_clear(slot_clear),
    .cp_chain_i(cp_chain_i),
    .cp_valid_i(cp_valid_i),
    .cp_even_i(cp_even_i),
    .cp_adv_i(cp_adv_i),
    .cp_stall_i(cp_stall_i),
    .cp_start(cp_start),
    .cp_done(cp_done),
    .cp_outcome(cp_outcome),
    .rg_start(rg_start),
    .rg_len(rg_len_i),
    .rg_done(rg_done),
    .rg_outcome(rg_outcome),
    .ref_we(cp_ref_wr),
    .ref_rd(rg_ref_rd),
    .ref_addr(cp_ref_cnt_q[11:0]),
    .obs_we(cp_obs_wr),
    .obs_rd(rg_obs_rd),
    .obs_addr(rg_obs_addr),
    .ca_valid(ca_valid),
    .ca_ready(ca_ready),
    .ca_phi(ca_phi),
    .ca_err(ca_err),
    .ca_last(ca_last)
);

bind fuj_corr_acc fuj_corr_acc_chk u_corr_acc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_clear(slot_clear),
    .ca_start(ca_start),
    .ca_valid(ca_valid),
    .ca_ready(ca_ready),
    .ca_phi(ca_phi),
    .ca_err(ca_err),
    .ca_last(ca_last),
    .ca_done(ca_done),
    .ca_outcome(ca_outcome),
    .ca_acc_flat(ca_acc_flat),
    .ca_we_s3(ca_we_s3)
);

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

bind fuj_cfr fuj_cfr_chk #(
    .LAT(36)
) u_cfr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .adv    (cf_adv_i),
    .beat_i (cf_beat_i),
    .valid_i(cf_valid_i),
    .ctrl   (cf_ctrl_i),
    .beat_o (cf_beat_o),
    .valid_o(cf_valid_o),
    .peak1  (u_stage1.cs_peak_s4),
    .peak2  (u_stage2.cs_peak_s4),
    .load1  (u_stage1.cs_load),
    .load2  (u_stage2.cs_load)
);

bind fuj_align fuj_align_chk #(
    .N_CHAIN(N_CHAIN)
) u_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_clear(slot_clear),
    .al_start(al_start),
    .al_done(al_done),
    .al_outcome(al_outcome),
    .al_rp_start(al_rp_start),
    .rp_valid(rp_valid),
    .rp_ready(rp_ready),
    .rp_phi(rp_phi),
    .rp_err(rp_err),
    .rp_last(rp_last),
    .rp_done(rp_done),
    .al_drain_go(al_drain_go),
    .pk_mul_load(pk_mul_load),
    .mu_valid(mu_valid),
    .al_state_q(al_state_q),
    .al_reconfig_i(al_reconfig_i),
    .al_delay_o(al_delay_o)
);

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

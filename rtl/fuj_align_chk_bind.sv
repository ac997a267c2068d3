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
    .al_live_i(al_live_i),
    .al_delay_o(al_delay_o)
);

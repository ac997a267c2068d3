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

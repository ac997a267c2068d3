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

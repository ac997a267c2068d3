+incdir+rtl
rtl/fuj_rst_sync.v
rtl/fuj_sync.v
rtl/fuj_qwave_rom.v
rtl/fuj_nco.v
rtl/fuj_basis_gen.v
rtl/fuj_sb_extract.v
rtl/fuj_sb_pd.v
rtl/fuj_interp_fir.v
rtl/fuj_upshift.v
rtl/fuj_interp_comb.v
rtl/fuj_fwd_path.v
rtl/fuj_coef_bank.v
rtl/fuj_chain.v
rtl/fuj_regs_chain.v
rtl/fuj_regs.v
rtl/fuj_dpd_top.v

+incdir+rtl
rtl/fuj_rst_sync.v
rtl/fuj_sync.v
rtl/fuj_qwave_rom.v
rtl/fuj_nco.v
rtl/fuj_cfr_rsq_rom.v
rtl/fuj_cfr_gain.v
rtl/fuj_cfr_stage.v
rtl/fuj_cfr.v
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
rtl/fuj_async_fifo.v
rtl/fuj_region_fir.v
rtl/fuj_obs_front.v
rtl/fuj_obs_edge.v
rtl/fuj_ram_sp.v
rtl/fuj_regen.v
rtl/fuj_capture.v
rtl/fuj_corr_acc.v
rtl/fuj_solver_lzd.v
rtl/fuj_solver_store.v
rtl/fuj_solver_mac.v
rtl/fuj_rsqrt_seed.v
rtl/fuj_rsqrt_mul.v
rtl/fuj_rsqrt.v
rtl/fuj_solver_post.v
rtl/fuj_solver_seq.v
rtl/fuj_solver.v
rtl/fuj_sched_resid.v
rtl/fuj_sched_chain.v
rtl/fuj_sched_frame.v
rtl/fuj_sched.v
rtl/fuj_align_mul.v
rtl/fuj_align_lane.v
rtl/fuj_align_peak.v
rtl/fuj_align.v
rtl/fuj_farrow_rom.v
rtl/fuj_farrow.v
rtl/fuj_adapt.v
rtl/fuj_dpd_top.v

rtl/fuj_axis_chk.sv
rtl/fuj_axis_chk_bind.sv
rtl/fuj_chain_chk.sv
rtl/fuj_chain_chk_bind.sv
rtl/fuj_coef_bank_chk.sv
rtl/fuj_coef_bank_chk_bind.sv
rtl/fuj_regs_chk.sv
rtl/fuj_regs_chk_bind.sv
rtl/fuj_sched_chk.sv
rtl/fuj_sched_chk_bind.sv
rtl/fuj_async_fifo_chk.sv
rtl/fuj_async_fifo_chk_bind.sv
rtl/fuj_capture_chk.sv
rtl/fuj_capture_chk_bind.sv
rtl/fuj_corr_acc_chk.sv
rtl/fuj_corr_acc_chk_bind.sv
rtl/fuj_solver_chk.sv
rtl/fuj_solver_chk_bind.sv
rtl/fuj_solver_post_chk.sv
rtl/fuj_solver_post_chk_bind.sv
rtl/fuj_cfr_chk.sv
rtl/fuj_cfr_chk_bind.sv
rtl/fuj_adapt_chk.sv
rtl/fuj_adapt_chk_bind.sv
rtl/fuj_align_chk.sv
rtl/fuj_align_chk_bind.sv
rtl/fuj_farrow_chk.sv
rtl/fuj_farrow_chk_bind.sv

rtl/fuj_axis_chk.sv
rtl/fuj_chain_chk.sv
rtl/fuj_coef_bank_chk.sv
rtl/fuj_regs_chk.sv
rtl/fuj_dpd_binds.sv

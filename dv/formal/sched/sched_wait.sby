[tasks]
bmc
pdr

[options]
bmc: mode bmc
bmc: depth 70
pdr: mode prove

[engines]
bmc: smtbmc yices
pdr: abc pdr

[script]
read_verilog -sv -formal -D FUJ_FV_WAIT -I . fuj_sched.v fuj_sched_frame.v fuj_sched_chain.v fuj_sched_resid.v fuj_sched_fv.sv
prep -top fuj_sched_fv

[files]
../../../rtl/fuj_sched.v
../../../rtl/fuj_sched_frame.v
../../../rtl/fuj_sched_chain.v
../../../rtl/fuj_sched_resid.v
../../../rtl/fuj_dpd_defs.vh
../../../rtl/fuj_regmap.vh
fuj_sched_fv.sv

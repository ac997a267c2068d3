# Atomic commits.
# ind (k-induction, smtbmc bitwuzla, depth 2, unbounded): the selected set
#   changes only by a flip, a flip shows the other bank exactly as it stood,
#   and a word changes only while its bank is inactive with no flip pending.
# pdr (abc pdr, unbounded): a beat among the last FUJ_FLIP_SETTLE entered
#   that names the inactive bank keeps FLIP_PEND high, and a flip happens
#   only while FLIP_PEND is high. With the ind properties this gives the
#   direct statement, a bank read by a beat in flight is never written.
# bmc (smtbmc bitwuzla, depth 12): all of the above and the direct
#   statement itself. Not part of make formal.
#
# Four fuj_coef_bank instances (CHAIN_ID 0 to 3, FIFTH_EN 1) share one free
# solver bus, whose chain field also takes the values 4 to 7 of chains that
# are not built. Each instance has free software writes, software and
# hardware swaps, rollbacks, reconfigurations, adv and even inputs.
#
# Assumptions, all environment rules of the interface specification:
# - reset is asserted in the first cycle and is free afterwards;
# - Coefficient access: a software write to a chain comes only while that
#   chain's ADAPT_ACTIVE is clear;
# - Where requests meet (APB COEF write and solver write): a solver write for
#   chain c comes only while ADAPT_ACTIVE of c is set;
# - Settings changes: a reconfiguration of a pair is applied only while the
#   pending commit is one of that pair, and without the CFR the pair's words
#   are zeroed in the application cycle.
# The harness also holds one freely chosen word (instance, sub-band, bank,
# index below 13, word 12 being the shift) constant through a run, so each
# assertion on that word covers every word.
#
# cfr (k-induction, smtbmc bitwuzla, depth 2, unbounded): the same
#   data properties with CFR_EN 1, which puts the CFR latency FUJ_LAT_CFR in
#   front of the predistorter, on two instances (CHAIN_ID 0 and 1). A
#   reconfiguration then comes only with its boundary beat and only when the
#   last one has passed the CFR, and the zero input comes in the cycle in
#   which beat b0 + FUJ_LAT_CFR enters. The chain's own timing of that input
#   is checked by the chain testbench and the bound checker, not here.
# cfrctl (abc pdr, unbounded): the pdr properties with CFR_EN 1 under the
#   same rules.
#

[tasks]
ind
pdr
bmc
cfr
cfrctl

[options]
ind: mode prove
ind: depth 2
pdr: mode prove
bmc: mode bmc
bmc: depth 12
cfr: mode prove
cfr: depth 2
cfrctl: mode prove

[engines]
ind: smtbmc bitwuzla
pdr: abc pdr
bmc: smtbmc bitwuzla
cfr: smtbmc bitwuzla
cfrctl: abc pdr

[script]
ind: read_verilog -sv -formal -D FUJ_FV_ATOMIC -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
pdr: read_verilog -sv -formal -D FUJ_FV_ATOMIC -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
bmc: read_verilog -sv -formal -D FUJ_FV_ATOMIC -D FUJ_FV_DATA -D FUJ_FV_CTRL -D FUJ_FV_DIRECT -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: read_verilog -sv -formal -D FUJ_FV_ATOMIC -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: chparam -set CFR_EN 1 -set N_INST 2 -set INST_W 1 fuj_coef_bank_fv
cfrctl: read_verilog -sv -formal -D FUJ_FV_ATOMIC -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfrctl: chparam -set CFR_EN 1 -set N_INST 2 -set INST_W 1 fuj_coef_bank_fv
prep -top fuj_coef_bank_fv

[files]
../../../rtl/fuj_coef_bank.v
../../../rtl/fuj_dpd_defs.vh
fuj_coef_bank_fv.sv

# Reconfiguration.
# ind (k-induction, smtbmc bitwuzla, depth 2, unbounded): a reconfiguration
#   of a pair sets every word of both banks of both its sub-bands to zero in
#   the cycle of its zero input, whatever else arrives in that cycle. The
#   select keeps its value, and FLIP_PEND is low in the next cycle unless a
#   new flip was requested with the clear or the pair is pending again.
# bmc (smtbmc bitwuzla, depth 12): the same. Not part of make formal.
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
#   properties with CFR_EN 1, which puts the CFR latency FUJ_LAT_CFR in
#   front of the predistorter, on two instances (CHAIN_ID 0 and 1). A
#   reconfiguration then comes only with its boundary beat and only when the
#   last one has passed the CFR, and the zero input comes in the cycle in
#   which beat b0 + FUJ_LAT_CFR enters. The chain's own timing of that input
#   is checked by the chain testbench and the bound checker, not here.
#

[tasks]
ind
bmc
cfr

[options]
ind: mode prove
ind: depth 2
bmc: mode bmc
bmc: depth 12
cfr: mode prove
cfr: depth 2

[engines]
ind: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cfr: smtbmc bitwuzla

[script]
ind: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
bmc: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -D FUJ_FV_CTRL -D FUJ_FV_DIRECT -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: chparam -set CFR_EN 1 -set N_INST 2 -set INST_W 1 fuj_coef_bank_fv
prep -top fuj_coef_bank_fv

[files]
../../../rtl/fuj_coef_bank.v
../../../rtl/fuj_dpd_defs.vh
fuj_coef_bank_fv.sv

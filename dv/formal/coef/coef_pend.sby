# FLIP_PEND timing.
# pdr (abc pdr, unbounded): FLIP_PEND equals a reference written from
#   Settings changes (high from t + 1 through the cycle in which beat b0 + 15
#   enters, b0 the first even beat entered after the request cycle t), and
#   the select flips exactly in the cycle after b0 enters. A reconfiguration
#   cancels a waiting flip and ends a running window. A rollback that meets
#   a waiting flip cancels it, and the select then keeps its value until the
#   next request. A pending reconfiguration of the pair holds FLIP_PEND high
#   and keeps flips waiting, and FLIP_PEND is high in every cycle in which
#   the pair's words are zeroed.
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
#   pending commit is one of that pair, and with CFR_LAT 0 the pair's words
#   are zeroed in the application cycle.
# The harness also holds one freely chosen word (instance, sub-band, bank,
# index below 13, word 12 being the shift) constant through a run, so each
# assertion on that word covers every word.
#
# cfr (abc pdr, unbounded): the same properties with CFR_LAT = 36, the
#   delay of the CFR in front of the predistorter, on one instance, because
#   the select and FLIP_PEND of an instance depend on none of the solver bus
#   and the other instances. A reconfiguration then comes only with its
#   boundary beat and only when the last one has passed the CFR, and the zero
#   input comes in the cycle in which beat b0 + 36 enters.
#

[tasks]
pdr
bmc
cfr

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 12
cfr: mode prove

[engines]
pdr: abc pdr
bmc: smtbmc bitwuzla
cfr: abc pdr

[script]
pdr: read_verilog -sv -formal -D FUJ_FV_PEND -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
bmc: read_verilog -sv -formal -D FUJ_FV_PEND -D FUJ_FV_DATA -D FUJ_FV_CTRL -D FUJ_FV_DIRECT -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: read_verilog -sv -formal -D FUJ_FV_PEND -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: chparam -set CFR_LAT 36 -set N_INST 1 -set INST_W 1 fuj_coef_bank_fv
prep -top fuj_coef_bank_fv

[files]
../../../rtl/fuj_coef_bank.v
../../../rtl/fuj_dpd_defs.vh
fuj_coef_bank_fv.sv

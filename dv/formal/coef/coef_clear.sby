# Reconfiguration.
# ind (k-induction, smtbmc bitwuzla, depth 2, unbounded): a reconfiguration
#   of a pair sets every word of both banks of both its sub-bands to zero,
#   except a word written in the same cycle, which holds the written value
#   (Where requests meet). The select keeps its value, and FLIP_PEND is low
#   in the next cycle unless a new flip was requested with the clear.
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
#   chain c comes only while ADAPT_ACTIVE of c is set.
# The harness also holds one freely chosen word (instance, sub-band, bank,
# index below 13, word 12 being the shift) constant through a run, so each
# assertion on that word covers every word.
#
# cfr (abc pdr, unbounded): the same properties with CFR_LAT = 36, the delay
#   of the CFR in front of the predistorter, on two instances (CHAIN_ID 0
#   and 1). A reconfiguration then comes only with its boundary beat, and
#   the clear, the FLIP_PEND hold and the kept write follow Settings changes.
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

[engines]
ind: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cfr: abc pdr

[script]
ind: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
bmc: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -D FUJ_FV_CTRL -D FUJ_FV_DIRECT -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: read_verilog -sv -formal -D FUJ_FV_CLEAR -D FUJ_FV_DATA -I . fuj_coef_bank.v fuj_coef_bank_fv.sv
cfr: chparam -set CFR_LAT 36 -set N_INST 2 -set INST_W 1 fuj_coef_bank_fv
prep -top fuj_coef_bank_fv

[files]
../../../rtl/fuj_coef_bank.v
../../../rtl/fuj_dpd_defs.vh
fuj_coef_bank_fv.sv

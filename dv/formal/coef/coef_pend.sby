# FLIP_PEND timing.
# ind (k-induction, smtbmc bitwuzla, depth 3, unbounded): FLIP_PEND equals a
#   reference written from Settings changes (high from t + 1 through the
#   cycle in which beat b0 + FUJ_FLIP_SETTLE - 1 enters, b0 the first even
#   beat entered after the request cycle t), and the select flips exactly in
#   the cycle after b0 enters. A reconfiguration cancels a waiting flip and
#   ends a running window. A rollback that meets a waiting flip cancels it,
#   and the select then keeps its value until the next request. A pending
#   reconfiguration of the pair holds FLIP_PEND high and keeps flips waiting,
#   and FLIP_PEND is high in every cycle in which the pair's words are zeroed.
#   Helper assertions tie the bank's request and settle registers to the
#   reference, so the proof needs no depth beyond 3.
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
# cfr (k-induction, smtbmc bitwuzla, depth 3, unbounded): the same
#   properties with CFR_EN 1, so that the CFR latency FUJ_LAT_CFR sits in
#   front of the predistorter and the window runs through the entry of
#   b0 + FUJ_FLIP_SETTLE + FUJ_LAT_CFR - 1. Two instances. A reconfiguration
#   then comes only with its boundary beat and only when the last one has
#   passed the CFR, and the zero input comes in the cycle in which beat
#   b0 + FUJ_LAT_CFR enters. pdr had left this task undecided at frame 55
#   before the helper assertions were added.
#
# The helper assertions read the bank's registers by hierarchical name, which
# only read_slang resolves, so this group is read with read_slang. setundef
# turns the undefined bits of out-of-range selects into free values.
#

[tasks]
ind
bmc
cfr

[options]
ind: mode prove
ind: depth 3
bmc: mode bmc
bmc: depth 12
cfr: mode prove
cfr: depth 3

[engines]
ind: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cfr: smtbmc bitwuzla

[script]
ind: read_slang -D FUJ_FV_PEND -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv --top fuj_coef_bank_fv
bmc: read_slang -D FUJ_FV_PEND -D FUJ_FV_DATA -D FUJ_FV_CTRL -D FUJ_FV_DIRECT -I . fuj_coef_bank.v fuj_coef_bank_fv.sv --top fuj_coef_bank_fv
cfr: read_slang -D FUJ_FV_PEND -D FUJ_FV_CTRL -I . fuj_coef_bank.v fuj_coef_bank_fv.sv --top fuj_coef_bank_fv -G CFR_EN=1 -G N_INST=2 -G INST_W=1
prep -top fuj_coef_bank_fv
setundef -anyseq

[files]
../../../rtl/fuj_coef_bank.v
../../../rtl/fuj_dpd_defs.vh
fuj_coef_bank_fv.sv

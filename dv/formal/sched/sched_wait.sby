# Retune wait outcome.
# ind (k-induction, smtbmc yices, depth 45, unbounded): a retune wait that
#   reaches its limit in a slot without an observation reset or a
#   reconfiguration ends the slot with STREAM_GAP when a clk_obs edge fell in
#   the wait, otherwise with ORX_TIMEOUT, or ROLLBACK while the owner's
#   sub-band is provisional. Helper assertions tie the slot timer and length
#   registers to the frame model, so that an induction trace of 45 steps
#   holds a whole slot of at most 40 cycles from its clear cycle. They read
#   the registers by hierarchical name, which only read_slang resolves.
#   abc pdr had left this group undecided.
# bmc (smtbmc yices, depth 70): the same. Not part of make formal.

[tasks]
ind
bmc

[options]
ind: mode prove
ind: depth 45
bmc: mode bmc
bmc: depth 70

[engines]
ind: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D FUJ_FV_WAIT -I . fuj_sched.v fuj_sched_frame.v fuj_sched_chain.v fuj_sched_resid.v fuj_sched_fv.sv --top fuj_sched_fv
prep -top fuj_sched_fv
setundef -anyseq

[files]
../../../rtl/fuj_sched.v
../../../rtl/fuj_sched_frame.v
../../../rtl/fuj_sched_chain.v
../../../rtl/fuj_sched_resid.v
../../../rtl/fuj_dpd_defs.vh
../../../rtl/fuj_regmap.vh
fuj_sched_fv.sv

# SCHEDULER PROOFS
# One sby file per property group (own, len, count, wait), run on the harness
# dv/formal/sched/fuj_sched_fv.sv at four chains and eight frame slots. The
# harness cuts the slot timer to 6 bits, assumes slot lengths of 4 to 40
# cycles and resets the slot length to 2 cycles, so that the first frame after
# reset ends after 16 cycles. Unit done, outcome and every register input are
# free. formal_sched runs:
#   pdr    abc pdr, unbounded, for own and len
#   ind    k-induction (smtbmc yices) at depth 45, unbounded, for wait
#   bmc    smtbmc yices at depth 45 for count, which checks every frame that
#          ends within 45 cycles of reset (up to seven entries of 4 cycles
#          after the 16-cycle first frame)
#   cover  smtbmc cover at depth 100: a solver start, a commit, a rollback and
#          a retune wait that ends at its limit with each of its two outcomes
# The unbounded count proof (abc pdr) took about ten times the CPU time of
# every other scheduler task together, so it runs as formal_sched_long in
# make release-check, beside the bounded runs of own, len and wait (smtbmc
# yices, depth 70) in formal_sched_bmc, which add nothing to their unbounded
# runs.
FORMAL += formal_sched
RELEASE_CHECKS += formal_sched_bmc formal_sched_long

FORMAL_SCHED_DIR := $(abspath $(BUILD))/formal_sched
FORMAL_SCHED_SRC := dv/formal/sched
FORMAL_SCHED_RUNS := own_pdr len_pdr wait_ind count_bmc
FORMAL_SCHED_BMC := own len wait
FORMAL_SCHED_LONG := count_pdr
FORMAL_SCHED_DEPS := rtl/fuj_sched.v rtl/fuj_sched_frame.v rtl/fuj_sched_chain.v \
  rtl/fuj_sched_resid.v rtl/fuj_dpd_defs.vh rtl/fuj_regmap.vh $(FORMAL_SCHED_SRC)/fuj_sched_fv.sv

# sby resolves the [files] paths from its working folder, so it runs in the
# folder of the .sby file. A run that ends in anything but PASS fails.
define formal_sched_run
	@mkdir -p $(FORMAL_SCHED_DIR)
	cd $(FORMAL_SCHED_SRC) && TMPDIR=/tmp sby -f -d $(FORMAL_SCHED_DIR)/$(1) $(2) $(3) \
	  > $(FORMAL_SCHED_DIR)/$(1).log 2>&1 || { tail -n 20 $(FORMAL_SCHED_DIR)/$(1).log; exit 1; }
	@test -f $(FORMAL_SCHED_DIR)/$(1)/PASS || { echo "formal_sched: $(1) did not end in PASS"; exit 1; }
endef

$(FORMAL_SCHED_DIR)/%_bmc/PASS: $(FORMAL_SCHED_SRC)/sched_%.sby $(FORMAL_SCHED_DEPS)
	$(call formal_sched_run,$*_bmc,sched_$*.sby,bmc)

$(FORMAL_SCHED_DIR)/%_pdr/PASS: $(FORMAL_SCHED_SRC)/sched_%.sby $(FORMAL_SCHED_DEPS)
	$(call formal_sched_run,$*_pdr,sched_$*.sby,pdr)

$(FORMAL_SCHED_DIR)/%_ind/PASS: $(FORMAL_SCHED_SRC)/sched_%.sby $(FORMAL_SCHED_DEPS)
	$(call formal_sched_run,$*_ind,sched_$*.sby,ind)

$(FORMAL_SCHED_DIR)/cover/PASS: $(FORMAL_SCHED_SRC)/sched_cover.sby $(FORMAL_SCHED_DEPS)
	$(call formal_sched_run,cover,sched_cover.sby,)

.PHONY: formal_sched formal_sched_bmc formal_sched_long
formal_sched: $(foreach r,$(FORMAL_SCHED_RUNS),$(FORMAL_SCHED_DIR)/$(r)/PASS) \
  $(FORMAL_SCHED_DIR)/cover/PASS

formal_sched_bmc: $(foreach g,$(FORMAL_SCHED_BMC),$(FORMAL_SCHED_DIR)/$(g)_bmc/PASS)

formal_sched_long: $(foreach r,$(FORMAL_SCHED_LONG),$(FORMAL_SCHED_DIR)/$(r)/PASS)

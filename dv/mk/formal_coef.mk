# COEFFICIENT BANK PROOFS
# Four fuj_coef_bank instances (CHAIN_ID 0 to 3) on one free solver bus, one
# sby file per property group, and each .sby file says which properties each
# task carries. formal_coef runs every task below, all unbounded:
#   ind     k-induction (smtbmc bitwuzla) without the CFR
#   pdr     abc pdr without the CFR, control properties of the atomic group
#   cfr     k-induction with CFR_EN 1 on two instances
#   cfrctl  abc pdr with CFR_EN 1, control properties of the atomic group
# The pend group reaches the RTL registers by hierarchical name and is read
# with read_slang. Task bmc is smtbmc bitwuzla to depth 12 over every property
# of its group. It needs up to 24 minutes a group, so it stays out of FORMAL
# and runs as formal_coef_bmc in make release-check.
FORMAL += formal_coef
RELEASE_CHECKS += formal_coef_bmc

FORMAL_COEF_DIR := $(abspath $(BUILD))/formal_coef
FORMAL_COEF_SRC := dv/formal/coef
FORMAL_COEF_DEPS := rtl/fuj_coef_bank.v rtl/fuj_dpd_defs.vh $(FORMAL_COEF_SRC)/fuj_coef_bank_fv.sv
FORMAL_COEF_TASKS_atomic := ind pdr cfr cfrctl
FORMAL_COEF_TASKS_owner := ind cfr
FORMAL_COEF_TASKS_write := ind cfr
FORMAL_COEF_TASKS_clear := ind cfr
FORMAL_COEF_TASKS_pend := ind cfr
FORMAL_COEF_GROUPS ?= atomic owner write clear pend
FORMAL_COEF_RUNS := $(foreach g,$(FORMAL_COEF_GROUPS),$(addprefix $(g)_,$(FORMAL_COEF_TASKS_$(g))))

# sby resolves the [files] paths from its working folder, so it runs in the
# folder of the .sby file. The task is the part of the run name after the
# last underscore.
$(FORMAL_COEF_DIR)/%/PASS: $(FORMAL_COEF_DEPS) $(wildcard $(FORMAL_COEF_SRC)/coef_*.sby)
	@mkdir -p $(FORMAL_COEF_DIR)
	cd $(FORMAL_COEF_SRC) && TMPDIR=/tmp sby -f -d $(FORMAL_COEF_DIR)/$* \
	  coef_$(firstword $(subst _, ,$*)).sby $(lastword $(subst _, ,$*)) \
	  > $(FORMAL_COEF_DIR)/$*.log 2>&1 || { tail -n 20 $(FORMAL_COEF_DIR)/$*.log; exit 1; }
	@test -f $@ || { echo "formal_coef: $* did not end in PASS"; exit 1; }

.PHONY: formal_coef formal_coef_bmc
formal_coef: $(foreach r,$(FORMAL_COEF_RUNS),$(FORMAL_COEF_DIR)/$(r)/PASS)

formal_coef_bmc: $(foreach g,$(FORMAL_COEF_GROUPS),$(FORMAL_COEF_DIR)/$(g)_bmc/PASS)

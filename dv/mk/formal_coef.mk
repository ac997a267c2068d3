# COEFFICIENT BANK PROOFS
# Four fuj_coef_bank instances (CHAIN_ID 0 to 3) on one free solver bus, one
# sby file per property group. Task ind is k-induction with smtbmc bitwuzla
# and pdr is abc pdr, both unbounded, and formal_coef runs them. Task bmc is
# smtbmc bitwuzla to depth 12 over every property of its group. It needs up to
# 24 minutes a group, so it stays out of FORMAL and runs as formal_coef_bmc.
# Task cfr runs the same groups with CFR_LAT = 36 on two instances, by
# k-induction for the data groups and abc pdr for pend, plus the atomic pdr
# properties as task cfrctl, and runs as formal_coef_cfr.
# Each .sby file says which properties each task carries.
FORMAL += formal_coef

FORMAL_COEF_DIR := $(abspath $(BUILD))/formal_coef
FORMAL_COEF_SRC := dv/formal/coef
FORMAL_COEF_DEPS := rtl/fuj_coef_bank.v rtl/fuj_dpd_defs.vh $(FORMAL_COEF_SRC)/fuj_coef_bank_fv.sv
FORMAL_COEF_TASKS_atomic := ind pdr
FORMAL_COEF_TASKS_owner := ind
FORMAL_COEF_TASKS_write := ind
FORMAL_COEF_TASKS_clear := ind
FORMAL_COEF_TASKS_pend := pdr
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

.PHONY: formal_coef formal_coef_bmc formal_coef_cfr
formal_coef: $(foreach r,$(FORMAL_COEF_RUNS),$(FORMAL_COEF_DIR)/$(r)/PASS)

formal_coef_bmc: $(foreach g,$(FORMAL_COEF_GROUPS),$(FORMAL_COEF_DIR)/$(g)_bmc/PASS)

formal_coef_cfr: $(foreach g,$(FORMAL_COEF_GROUPS),$(FORMAL_COEF_DIR)/$(g)_cfr/PASS) \
  $(FORMAL_COEF_DIR)/atomic_cfrctl/PASS

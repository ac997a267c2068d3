# SCHEDULER UNIT TEST
# tb_sched at four chains and eight frame slots with stand-in adaptation units,
# a slot-level model and the bound checker, in the default and the minimal
# sub-band set, and the self-test of the scheduler's reference model.
UNIT_SCHED_DIR := $(BUILD)/unit_sched
UNIT_SCHED_SRC := rtl/fuj_sched.v rtl/fuj_sched_frame.v rtl/fuj_sched_chain.v rtl/fuj_sched_resid.v \
  rtl/fuj_sched_chk.sv rtl/fuj_sched_chk_bind.sv dv/unit/sched/tb_sched.sv
UNIT_SCHED_DEPS := $(UNIT_SCHED_SRC) $(SIM_FLAGS) rtl/fuj_dpd_defs.vh rtl/fuj_regmap.vh dv/mk/unit_sched.mk
UNIT_SCHED_G_default := N_CHAIN=4 FRAME_SLOTS=8 FIFTH_EN=1
UNIT_SCHED_G_minimal := N_CHAIN=4 FRAME_SLOTS=8 FIFTH_EN=0
UNIT_SCHED_SEED ?= 1
UNIT_SCHED_BUILDS ?= default minimal

TESTS += test_unit_sched

$(UNIT_SCHED_DIR)/%/Vtb_sched: $(UNIT_SCHED_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --Mdir $(@D) -o Vtb_sched --top-module tb_sched --timescale 1ns/1ps -Irtl \
	  $(addprefix -G,$(UNIT_SCHED_G_$*)) $(UNIT_SCHED_SRC) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

.PHONY: build-test_unit_sched test_unit_sched
build-test_unit_sched: $(foreach b,$(UNIT_SCHED_BUILDS),$(UNIT_SCHED_DIR)/$(b)/Vtb_sched)

test_unit_sched: build-test_unit_sched dv/model/fuj_model_sched.py
	@test -n "$(strip $(UNIT_SCHED_BUILDS))" || { echo "test_unit_sched: no build selected"; exit 1; }
	$(PYTHON) dv/model/fuj_model_sched.py
	@set -e; for b in $(UNIT_SCHED_BUILDS); do \
	  $(UNIT_SCHED_DIR)/$$b/Vtb_sched $(SIM_RUN_FLAGS) +seed=$(UNIT_SCHED_SEED); \
	done

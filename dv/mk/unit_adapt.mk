# ADAPTATION LOOP SMOKE TEST
# The whole top at two chains and two frame slots, one chain adapting L3 and
# U3 through the PA and ORx models. It checks the retune pulse, slot length,
# LAST_OUTCOME, ownership, owner-only bank writes, the stored delays and the
# phase cycle counts against the slot budget. Coefficient values are checked
# by the top-level tests.
UNIT_ADAPT_DIR := $(BUILD)/unit_adapt
UNIT_ADAPT_TB := dv/tb/fuj_pa_model.sv dv/tb/fuj_orx_model.sv dv/unit/adapt/tb_unit_adapt.sv
UNIT_ADAPT_DEPS := $(UNIT_ADAPT_TB) $(SIM_FLAGS) $(RTL_F) $(CHK_F) $(wildcard rtl/*.v rtl/*.sv rtl/*.vh) dv/mk/unit_adapt.mk
UNIT_ADAPT_G_default := N_CHAIN=2 FRAME_SLOTS=2 FIFTH_EN=1
UNIT_ADAPT_G_minimal := N_CHAIN=2 FRAME_SLOTS=2 FIFTH_EN=0
UNIT_ADAPT_BUILDS ?= default minimal

TESTS += test_unit_adapt

$(UNIT_ADAPT_DIR)/%/Vtb_unit_adapt: $(UNIT_ADAPT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --top-module tb_unit_adapt --Mdir $(@D) -o Vtb_unit_adapt \
	  $(addprefix -G,$(UNIT_ADAPT_G_$*)) -f $(RTL_F) -f $(CHK_F) $(UNIT_ADAPT_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

.PHONY: build-test_unit_adapt test_unit_adapt
build-test_unit_adapt: $(foreach b,$(UNIT_ADAPT_BUILDS),$(UNIT_ADAPT_DIR)/$(b)/Vtb_unit_adapt)

test_unit_adapt: build-test_unit_adapt dv/model/fuj_model_adapt.py
	$(PYTHON) dv/model/fuj_model_adapt.py --lpf-only --out $(UNIT_ADAPT_DIR)
	@test -n "$(strip $(UNIT_ADAPT_BUILDS))" || { echo "test_unit_adapt: no build selected"; exit 1; }
	@set -e; for b in $(UNIT_ADAPT_BUILDS); do \
	  $(UNIT_ADAPT_DIR)/$$b/Vtb_unit_adapt $(SIM_RUN_FLAGS) +ORX_LPF=$(UNIT_ADAPT_DIR)/orx_lpf.txt \
	    > $(UNIT_ADAPT_DIR)/$$b.log 2>&1 || { cat $(UNIT_ADAPT_DIR)/$$b.log; exit 1; }; \
	  cat $(UNIT_ADAPT_DIR)/$$b.log; \
	done

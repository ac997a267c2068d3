# Unit test of both CFR stages against the CFR reference model.

TESTS += test_unit_cfr

UNIT_CFR_DIR := $(BUILD)/unit_cfr
UNIT_CFR_BIN := $(UNIT_CFR_DIR)/obj/Vtb_cfr
UNIT_CFR_RTL := rtl/fuj_cfr_rsq_rom.v rtl/fuj_cfr_gain.v rtl/fuj_cfr_stage.v rtl/fuj_cfr.v
UNIT_CFR_SRC := rtl/fuj_cfr_chk.sv rtl/fuj_cfr_chk_bind.sv $(UNIT_CFR_RTL) dv/unit/cfr/tb_cfr.sv
UNIT_CFR_SEEDS := 1 2 3
UNIT_CFR_CYCLES := 60000

.PHONY: build-test_unit_cfr test_unit_cfr

build-test_unit_cfr: $(UNIT_CFR_BIN)

$(UNIT_CFR_BIN): $(SIM_FLAGS) $(UNIT_CFR_SRC) rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_split_mul.vh
	@mkdir -p $(UNIT_CFR_DIR)
	$(VERILATOR) $(VFLAGS_UNIT) --Mdir $(UNIT_CFR_DIR)/obj -Irtl --top-module tb_cfr \
	  -o Vtb_cfr $(UNIT_CFR_SRC)

test_unit_cfr: build-test_unit_cfr
	@set -e; for seed in $(UNIT_CFR_SEEDS); do \
	  echo "test_unit_cfr: seed $$seed"; \
	  $(UNIT_CFR_BIN) $(SIM_RUN_FLAGS) +seed=$$seed +cycles=$(UNIT_CFR_CYCLES) \
	    +trace=$(UNIT_CFR_DIR)/trace_$$seed.txt; \
	done
	$(PYTHON) dv/unit/cfr/check_cfr.py $(foreach s,$(UNIT_CFR_SEEDS),$(UNIT_CFR_DIR)/trace_$(s).txt)

# CORRELATION ACCUMULATOR UNIT TEST
# Sample streams with random valid gaps, aborts and full-scale sums, checked
# entry by entry against exact integer sums, with the bound checker.
UNIT_CORR_DIR := $(BUILD)/unit_corr
UNIT_CORR_BIN := $(UNIT_CORR_DIR)/obj/Vfuj_corr_acc_tb
UNIT_CORR_SRC := rtl/fuj_corr_acc.v rtl/fuj_corr_acc_chk.sv rtl/fuj_corr_acc_chk_bind.sv \
  dv/unit/corr/fuj_corr_acc_tb.sv
UNIT_CORR_DEPS := $(UNIT_CORR_SRC) $(SIM_FLAGS) rtl/fuj_dpd_defs.vh dv/mk/unit_corr.mk
UNIT_CORR_SEED ?= 1

TESTS += test_unit_corr

$(UNIT_CORR_BIN): $(UNIT_CORR_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module fuj_corr_acc_tb --timescale 1ns/1ps --Mdir $(@D) \
	  $(UNIT_CORR_SRC) > $(UNIT_CORR_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_CORR_DIR)/build.log; exit 1; }

.PHONY: build-test_unit_corr test_unit_corr
build-test_unit_corr: $(UNIT_CORR_BIN)

test_unit_corr: build-test_unit_corr
	$(PYTHON) dv/unit/corr/corr_gen.py --seed $(UNIT_CORR_SEED) \
	  --out $(UNIT_CORR_DIR)/cases.txt --meta $(UNIT_CORR_DIR)/cases.json
	$(UNIT_CORR_BIN) $(SIM_RUN_FLAGS) +cases=$(UNIT_CORR_DIR)/cases.txt \
	  +results=$(UNIT_CORR_DIR)/results.txt
	$(PYTHON) dv/unit/corr/corr_check.py --cases $(UNIT_CORR_DIR)/cases.txt \
	  --meta $(UNIT_CORR_DIR)/cases.json --results $(UNIT_CORR_DIR)/results.txt

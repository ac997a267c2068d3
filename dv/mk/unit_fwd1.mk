# Unit test of the basis generator and both sub-band extractors.

TESTS += test_unit_fwd1

UNIT_FWD1_DIR := $(BUILD)/unit_fwd1
UNIT_FWD1_BIN := $(UNIT_FWD1_DIR)/obj/Vtb_fwd1
UNIT_FWD1_SRC := dv/unit/fwd1/tb_fwd1.sv rtl/fuj_qwave_rom.v rtl/fuj_nco.v \
  rtl/fuj_basis_gen.v rtl/fuj_sb_extract.v
UNIT_FWD1_SEEDS := 1 2 3
UNIT_FWD1_CYCLES := 40000

.PHONY: build-test_unit_fwd1 test_unit_fwd1

build-test_unit_fwd1: $(UNIT_FWD1_BIN)

$(UNIT_FWD1_BIN): $(SIM_FLAGS) $(UNIT_FWD1_SRC) rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_split_mul.vh
	@mkdir -p $(UNIT_FWD1_DIR)
	$(VERILATOR) $(VFLAGS_UNIT) --Mdir $(UNIT_FWD1_DIR)/obj -Irtl --top-module tb_fwd1 \
	  -o Vtb_fwd1 $(UNIT_FWD1_SRC)

test_unit_fwd1: build-test_unit_fwd1
	@set -e; for seed in $(UNIT_FWD1_SEEDS); do \
	  echo "test_unit_fwd1: seed $$seed"; \
	  $(UNIT_FWD1_BIN) $(SIM_RUN_FLAGS) +seed=$$seed +cycles=$(UNIT_FWD1_CYCLES) \
	    +trace=$(UNIT_FWD1_DIR)/trace_$$seed.txt; \
	  $(PYTHON) dv/unit/fwd1/check_fwd1.py $(UNIT_FWD1_DIR)/trace_$$seed.txt; \
	done

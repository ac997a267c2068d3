# CAPTURE BUFFERS AND REFERENCE REGENERATION UNIT TEST
# Two chains with owner gaps, captures at random NCO phases, nominal delays
# 0 and 1950, aborts and a reset, checked against the specification model.
# The macro build maps both SRAMs to fakeram tiles and their model.
TESTS += test_unit_capture

UNIT_CAPTURE_DIR := $(BUILD)/unit_capture
UNIT_CAPTURE_RTL := rtl/fuj_qwave_rom.v rtl/fuj_nco.v rtl/fuj_basis_gen.v rtl/fuj_sb_extract.v \
  rtl/fuj_sb_pd.v rtl/fuj_interp_fir.v rtl/fuj_upshift.v rtl/fuj_interp_comb.v \
  rtl/fuj_fwd_path.v rtl/fuj_region_fir.v rtl/fuj_ram_sp.v rtl/fuj_regen.v rtl/fuj_capture.v \
  rtl/fuj_corr_acc.v
UNIT_CAPTURE_TB := rtl/fuj_capture_chk.sv rtl/fuj_capture_chk_bind.sv dv/unit/capture/tb_unit_capture.sv
UNIT_CAPTURE_DEPS := $(UNIT_CAPTURE_RTL) $(UNIT_CAPTURE_TB) $(SIM_FLAGS) rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_regmap.vh \
  dv/mk/unit_capture.mk
UNIT_CAPTURE_SEEDS := 1 2
UNIT_CAPTURE_SLOTS := 16
UNIT_CAPTURE_MACRO_SEED := 3
UNIT_CAPTURE_MACRO_SLOTS := 6
UNIT_CAPTURE_BUILDS ?= beh macro

$(UNIT_CAPTURE_DIR)/beh/Vtb_unit_capture: $(UNIT_CAPTURE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module tb_unit_capture --timescale 1ns/1ps --Mdir $(@D) \
	  -o Vtb_unit_capture $(UNIT_CAPTURE_RTL) $(UNIT_CAPTURE_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }
	@touch $@

$(UNIT_CAPTURE_DIR)/macro/Vtb_unit_capture: $(UNIT_CAPTURE_DEPS) dv/models/fakeram7_2048x39.v
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl +define+FUJ_ASAP7_MACROS --top-module tb_unit_capture --timescale 1ns/1ps \
	  --Mdir $(@D) -o Vtb_unit_capture $(UNIT_CAPTURE_RTL) dv/models/fakeram7_2048x39.v \
	  $(UNIT_CAPTURE_TB) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	@touch $@

.PHONY: build-test_unit_capture test_unit_capture
build-test_unit_capture: $(foreach b,$(UNIT_CAPTURE_BUILDS),$(UNIT_CAPTURE_DIR)/$(b)/Vtb_unit_capture)

test_unit_capture: build-test_unit_capture
	@test -n "$(filter beh macro,$(UNIT_CAPTURE_BUILDS))" || { echo "test_unit_capture: no build selected"; exit 1; }
ifneq ($(filter beh,$(UNIT_CAPTURE_BUILDS)),)
	@set -e; for s in $(UNIT_CAPTURE_SEEDS); do \
	  $(UNIT_CAPTURE_DIR)/beh/Vtb_unit_capture $(SIM_RUN_FLAGS) +seed=$$s \
	    +slots=$(UNIT_CAPTURE_SLOTS) +trace=$(UNIT_CAPTURE_DIR)/beh/trace_$$s.txt; \
	  $(PYTHON) dv/unit/capture/capture_check.py $(UNIT_CAPTURE_DIR)/beh/trace_$$s.txt; \
	done
endif
ifneq ($(filter macro,$(UNIT_CAPTURE_BUILDS)),)
	@set -e; $(UNIT_CAPTURE_DIR)/macro/Vtb_unit_capture $(SIM_RUN_FLAGS) +seed=$(UNIT_CAPTURE_MACRO_SEED) \
	  +slots=$(UNIT_CAPTURE_MACRO_SLOTS) +trace=$(UNIT_CAPTURE_DIR)/macro/trace.txt; \
	$(PYTHON) dv/unit/capture/capture_check.py $(UNIT_CAPTURE_DIR)/macro/trace.txt
endif

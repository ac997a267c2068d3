# ALIGNMENT AND FARROW UNIT TESTS
UNIT_ALIGN_DIR := $(BUILD)/unit_align
UNIT_ALIGN_RTL := rtl/fuj_align_mul.v rtl/fuj_align_lane.v rtl/fuj_align_peak.v rtl/fuj_align.v
UNIT_FARROW_RTL := rtl/fuj_farrow_rom.v rtl/fuj_farrow.v
UNIT_ALIGN_CHK := rtl/fuj_align_chk.sv rtl/fuj_align_chk_bind.sv
UNIT_FARROW_CHK := rtl/fuj_farrow_chk.sv rtl/fuj_farrow_chk_bind.sv
UNIT_ALIGN_INC := rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_regmap.vh
UNIT_ALIGN_SEED ?= 1
UNIT_FARROW_SEED ?= 1

# build name, FARROW_EN
UNIT_ALIGN_BUILDS := full:1 int:0

define unit_align_rules
UNIT_ALIGN_BIN_$(1) := $$(UNIT_ALIGN_DIR)/align_$(1)/Vtb_align
UNIT_FARROW_BIN_$(1) := $$(UNIT_ALIGN_DIR)/farrow_$(1)/Vtb_farrow

$$(UNIT_ALIGN_BIN_$(1)): $$(SIM_FLAGS) $$(UNIT_ALIGN_RTL) $$(UNIT_ALIGN_CHK) dv/unit/align/tb_align.sv \
  $$(UNIT_ALIGN_INC) dv/mk/unit_align.mk
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS_UNIT) -Irtl --top-module tb_align --timescale 1ns/1ps --Mdir $$(@D) \
	  -GFARROW_EN=$(2) $$(UNIT_ALIGN_RTL) $$(UNIT_ALIGN_CHK) dv/unit/align/tb_align.sv \
	  > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; exit 1; }

$$(UNIT_FARROW_BIN_$(1)): $$(SIM_FLAGS) $$(UNIT_FARROW_RTL) $$(UNIT_FARROW_CHK) \
  dv/unit/align/tb_farrow.sv $$(UNIT_ALIGN_INC) dv/mk/unit_align.mk
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS_UNIT) -Irtl --top-module tb_farrow --timescale 1ns/1ps --Mdir $$(@D) \
	  -GFARROW_EN=$(2) $$(UNIT_FARROW_RTL) $$(UNIT_FARROW_CHK) \
	  dv/unit/align/tb_farrow.sv > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; exit 1; }

TESTS += test_unit_align_$(1) test_unit_farrow_$(1)

.PHONY: build-test_unit_align_$(1) test_unit_align_$(1)
build-test_unit_align_$(1): $$(UNIT_ALIGN_BIN_$(1))

test_unit_align_$(1): build-test_unit_align_$(1)
	$$(PYTHON) dv/unit/align/align_gen.py --seed $$(UNIT_ALIGN_SEED) \
	  --out $$(UNIT_ALIGN_DIR)/align_$(1)/cases.txt --data $$(UNIT_ALIGN_DIR)/align_$(1)/cases.npz
	$$(UNIT_ALIGN_BIN_$(1)) $$(SIM_RUN_FLAGS) +seed=$$(UNIT_ALIGN_SEED) \
	  +cases=$$(UNIT_ALIGN_DIR)/align_$(1)/cases.txt \
	  +results=$$(UNIT_ALIGN_DIR)/align_$(1)/results.txt
	$$(PYTHON) dv/unit/align/align_check.py --farrow-en $(2) \
	  --data $$(UNIT_ALIGN_DIR)/align_$(1)/cases.npz \
	  --results $$(UNIT_ALIGN_DIR)/align_$(1)/results.txt

.PHONY: build-test_unit_farrow_$(1) test_unit_farrow_$(1)
build-test_unit_farrow_$(1): $$(UNIT_FARROW_BIN_$(1))

test_unit_farrow_$(1): build-test_unit_farrow_$(1)
	$$(PYTHON) dv/unit/align/farrow_gen.py --seed $$(UNIT_FARROW_SEED) \
	  --out $$(UNIT_ALIGN_DIR)/farrow_$(1)/cases.txt \
	  --data $$(UNIT_ALIGN_DIR)/farrow_$(1)/cases.npz
	$$(UNIT_FARROW_BIN_$(1)) $$(SIM_RUN_FLAGS) +seed=$$(UNIT_FARROW_SEED) \
	  +cases=$$(UNIT_ALIGN_DIR)/farrow_$(1)/cases.txt \
	  +results=$$(UNIT_ALIGN_DIR)/farrow_$(1)/results.txt
	$$(PYTHON) dv/unit/align/farrow_check.py --farrow-en $(2) \
	  --data $$(UNIT_ALIGN_DIR)/farrow_$(1)/cases.npz \
	  --results $$(UNIT_ALIGN_DIR)/farrow_$(1)/results.txt
endef

$(foreach b,$(UNIT_ALIGN_BUILDS),$(eval $(call unit_align_rules,$(word 1,$(subst :, ,$(b))),$(word 2,$(subst :, ,$(b))))))

# LINT AND ELABORATION
# Both units are also linted and elaborated alone, at both FARROW_EN
# settings, because the shipped builds cover only one setting each.
UNIT_ALIGN_TOPS := fuj_align fuj_farrow
UNIT_ALIGN_ALL := $(UNIT_ALIGN_RTL) $(UNIT_FARROW_RTL)

.PHONY: lint-unit-align elab-unit-align
lint: lint-unit-align
elab: elab-unit-align

lint-unit-align: $(UNIT_ALIGN_ALL) $(UNIT_ALIGN_INC) $(LINT_VLT)
	for top in $(UNIT_ALIGN_TOPS); do for farrow in 0 1; do \
	  $(VERILATOR) --lint-only --quiet -Wall +1364-2005ext+v -Irtl --top-module $$top $(LINT_VLT) \
	    -GFARROW_EN=$$farrow $(UNIT_ALIGN_ALL) || exit 1; \
	  $(SLANG) -q --std 1364-2005 -Werror -Irtl --top $$top -G FARROW_EN=$$farrow \
	    $(UNIT_ALIGN_ALL) || exit 1; \
	done; done
	$(VERILATOR) --lint-only --quiet -Wall -sv -Irtl --top-module fuj_align $(LINT_VLT) \
	  $(UNIT_ALIGN_RTL) rtl/fuj_align_chk.sv

elab-unit-align: $(UNIT_ALIGN_ALL) $(UNIT_ALIGN_INC) syn/elab.ys
	@mkdir -p $(BUILD)/elab
	for top in $(UNIT_ALIGN_TOPS); do for farrow in 0 1; do \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/unit-$$top-$$farrow.log \
	    -p "read_slang --keep-hierarchy --top $$top -G FARROW_EN=$$farrow -Irtl $(UNIT_ALIGN_ALL); \
	    hierarchy -check -top $$top; script syn/elab.ys" || exit 1; \
	done; done

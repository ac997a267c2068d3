# REGISTER FILE UNIT TEST
# tb_regs in the default build at eight chains, in the minimal build at two
# chains and eight frame slots and with the CFR registers at two chains, with
# the bound checker, and the C register header compiled against the register map.
UNIT_REGS_DIR := $(BUILD)/unit_regs
UNIT_REGS_SRC := dv/tb/fuj_tb_pkg.sv rtl/fuj_regs.v rtl/fuj_regs_chain.v rtl/fuj_regs_chk.sv \
  rtl/fuj_regs_chk_bind.sv dv/unit/regs/tb_regs.sv
UNIT_REGS_DEPS := $(UNIT_REGS_SRC) $(SIM_FLAGS) rtl/fuj_dpd_defs.vh rtl/fuj_regmap.vh dv/mk/unit_regs.mk
UNIT_REGS_G_default := $(PARAMS_default) N_CHAIN=8 FRAME_SLOTS=32
UNIT_REGS_G_minimal := $(PARAMS_minimal) N_CHAIN=2 FRAME_SLOTS=8
UNIT_REGS_G_cfr := CFR_EN=1 FIFTH_EN=1 FARROW_EN=1 N_CHAIN=2 FRAME_SLOTS=8
UNIT_REGS_SEED ?= 1
UNIT_REGS_BUILDS ?= default minimal cfr
UNIT_REGS_CC ?= gcc

TESTS += test_unit_regs

$(UNIT_REGS_DIR)/%/Vtb_regs: $(UNIT_REGS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) --Mdir $(@D) -o Vtb_regs --top-module tb_regs --timescale 1ns/1ps -Irtl \
	  $(addprefix -G,$(UNIT_REGS_G_$*)) $(UNIT_REGS_SRC)

# _Static_assert is a C11 keyword that gcc accepts in C99 mode, so the header
# alone is also compiled with -pedantic.
$(UNIT_REGS_DIR)/header_test: dv/unit/regs/regs_header_test.c sw/fuj_dpd_regs.h
	@mkdir -p $(@D)
	printf '#include "fuj_dpd_regs.h"\nint fuj_regs_probe;\n' | \
	  $(UNIT_REGS_CC) -std=c99 -pedantic -Wall -Wextra -Werror -Isw -fsyntax-only -x c -
	$(UNIT_REGS_CC) -std=c99 -Wall -Wextra -Werror -Isw -o $@ $<

.PHONY: build-test_unit_regs test_unit_regs
build-test_unit_regs: $(foreach b,$(UNIT_REGS_BUILDS),$(UNIT_REGS_DIR)/$(b)/Vtb_regs) \
  $(UNIT_REGS_DIR)/header_test

test_unit_regs: build-test_unit_regs
	$(UNIT_REGS_DIR)/header_test
	@test -n "$(strip $(UNIT_REGS_BUILDS))" || { echo "test_unit_regs: no build selected"; exit 1; }
	@set -e; for b in $(UNIT_REGS_BUILDS); do \
	  echo "test_unit_regs: $$b"; \
	  $(UNIT_REGS_DIR)/$$b/Vtb_regs $(SIM_RUN_FLAGS) +seed=$(UNIT_REGS_SEED); \
	done

# The register map of the interface specification, read from its tables,
# against the C header and the reference model's register table. Any header
# line that is not understood fails.
TESTS += test_regs_spec

.PHONY: build-test_regs_spec test_regs_spec
build-test_regs_spec:
test_regs_spec: build-test_regs_spec
	$(PYTHON) dv/unit/regs/check_regmap.py --spec doc/interface.rst --header sw/fuj_dpd_regs.h

# OBSERVATION FRONT UNIT TEST
# The front and a bare FIFO under random ORx traffic, retunes, faults and a
# reset of each domain alone, at 2:1 and at unrelated clock periods. The log
# is checked by a model of the observation front arithmetic, and the FIFO by
# sequence numbers and the bound checker.
UNIT_OBS_DIR := $(BUILD)/unit_obs
UNIT_OBS_BIN := $(UNIT_OBS_DIR)/obj/Vfuj_obs_front_tb
UNIT_OBS_RTL := rtl/fuj_obs_front.v rtl/fuj_region_fir.v rtl/fuj_async_fifo.v rtl/fuj_sync.v \
  rtl/fuj_rst_sync.v rtl/fuj_qwave_rom.v
UNIT_OBS_TB := rtl/fuj_async_fifo_chk.sv rtl/fuj_async_fifo_chk_bind.sv dv/unit/obs/fuj_obs_front_tb.sv
UNIT_OBS_DEPS := $(UNIT_OBS_RTL) $(SIM_FLAGS) $(UNIT_OBS_TB) rtl/fuj_dpd_defs.vh rtl/fuj_rnd_sat.vh rtl/fuj_split_mul.vh rtl/fuj_regmap.vh dv/mk/unit_obs.mk
# clk_obs periods in ps: the block's 2:1, a slower unrelated one, and one
# faster than clk_dp so that the FIFO fills and holds tready low
UNIT_OBS_PERIODS ?= 4340 4877 1447
UNIT_OBS_SEED ?= 1
UNIT_OBS_SLOTS ?= 24

TESTS += test_unit_obs

$(UNIT_OBS_BIN): $(UNIT_OBS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_UNIT) -Irtl --top-module fuj_obs_front_tb --Mdir $(@D) \
	  $(UNIT_OBS_RTL) $(UNIT_OBS_TB) > $(UNIT_OBS_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_OBS_DIR)/build.log; exit 1; }

.PHONY: build-test_unit_obs test_unit_obs
build-test_unit_obs: $(UNIT_OBS_BIN)

test_unit_obs: build-test_unit_obs
	@set -e; for period in $(UNIT_OBS_PERIODS); do \
	  echo "clk_obs period $$period ps"; \
	  $(UNIT_OBS_BIN) $(SIM_RUN_FLAGS) +seed=$(UNIT_OBS_SEED) +slots=$(UNIT_OBS_SLOTS) \
	    +obs_period_ps=$$period +log=$(UNIT_OBS_DIR)/obs_$$period.log \
	    $$(test $$period -lt 2170 && echo +expect_full); \
	  $(PYTHON) dv/unit/obs/obs_check.py --log $(UNIT_OBS_DIR)/obs_$$period.log; \
	done

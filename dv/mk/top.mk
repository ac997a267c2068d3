# TOP-LEVEL TESTS
TOP_BUILD := $(BUILD)/top
TOP_TB := dv/tb/fuj_tb_pkg.sv dv/tb/fuj_tb_top.sv
TOP_VLT := dv/tb/fuj_tb.vlt
TOP_CHK := $(wildcard $(CHK_F))
TOP_DEPS = dv/mk/top.mk $(TOP_TB) $(TOP_VLT) $(RTL_F) $(TOP_CHK) $(wildcard rtl/*.v rtl/*.sv rtl/*.vh)

# The minimal build runs four chains to keep its compile short.
TOP_N_CHAIN_default := 8
TOP_N_CHAIN_minimal := 4

top_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(PARAMS_$(1))))

$(TOP_BUILD)/%/obj/Vfuj_tb_top: $(TOP_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ps/1ps --top-module fuj_tb_top \
	  -GN_CHAIN=$(TOP_N_CHAIN_$*) $(addprefix -G,$(PARAMS_$*)) $(TOP_VLT) -f $(RTL_F) $(addprefix -f ,$(TOP_CHK)) \
	  $(TOP_TB) --Mdir $(@D) -o Vfuj_tb_top > $(TOP_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(TOP_BUILD)/$*/build.log; exit 1; }

# A test without a case of its own in the script generator runs the basic
# script (today test_obs_reset, test_fwd_gap and test_fwd_full_scale).
top_gen = $(if $(shell grep -s -q '"$(1)"' dv/model/gen_case.py && echo y),$(1),fwd_basic)

# $(1) test, $(2) build, $(3) seed, $(4) testbench plusargs
define TOP_TEST
TESTS += test_$(1)
.PHONY: build-test_$(1) test_$(1)
build-test_$(1): $(TOP_BUILD)/$(2)/obj/Vfuj_tb_top
test_$(1): build-test_$(1)
	@rm -rf $(TOP_BUILD)/$(1) && mkdir -p $(TOP_BUILD)/$(1)
	$(PYTHON) dv/model/gen_case.py --seed $(3) --test $(call top_gen,$(1)) \
	  --chains $(TOP_N_CHAIN_$(2)) --fifth $(call top_param,$(2),FIFTH_EN) --out $(TOP_BUILD)/$(1)
	$(TOP_BUILD)/$(2)/obj/Vfuj_tb_top $(SIM_RUN_FLAGS) +verilator+seed+$(3) +SEED=$(3) \
	  +DIR=$(TOP_BUILD)/$(1) +REQUIRE=$(or $(TOP_REQUIRE_$(1)),$(TOP_COVER)) $(4) \
	  > $(TOP_BUILD)/$(1)/sim.log 2>&1; \
	  rc=$$$$?; cat $(TOP_BUILD)/$(1)/sim.log; exit $$$$rc
	$(PYTHON) dv/model/check_top.py $(TOP_BUILD)/$(1) --chains $(TOP_N_CHAIN_$(2)) \
	  --fifth $(call top_param,$(2),FIFTH_EN) --cfr $(call top_param,$(2),CFR_EN) \
	  --farrow $(call top_param,$(2),FARROW_EN)
endef

TOP_COVER := long_gap,gap_latency,stall_longer_than_pipeline,idle_cnt_checked,stall_cnt_checked
TOP_REQUIRE_fwd_swap := $(TOP_COVER),swap_under_traffic
TOP_REQUIRE_fwd_reconfig := $(TOP_COVER),commit_under_traffic
TOP_REQUIRE_regs_map := $(TOP_COVER),counter_clear,pslverr
TOP_REQUIRE_fwd_reset := $(TOP_COVER),dp_reset_inflight,apb_wait_through_dp_reset,apb_first_cycle_dp,beat_first_cycle_dp
TOP_REQUIRE_obs_reset := $(TOP_COVER),obs_reset_inflight,apb_during_obs_reset,apb_first_cycle_obs,beat_first_cycle_obs,orx_first_cycle_obs
TOP_REQUIRE_fwd_full_scale := $(TOP_COVER),full_scale_input
TOP_REQUIRE_fwd_gap := long_gap,gap_latency,idle_cnt_checked

$(eval $(call TOP_TEST,fwd_basic,default,101,+CYCLES=30000 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_swap,default,102,+CYCLES=30000 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_reconfig,default,103,+CYCLES=30000 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_bypass,default,104,+CYCLES=20000 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,regs_map,default,105,+CYCLES=20000 +CNT_READ_EVERY=3000))
$(eval $(call TOP_TEST,fwd_reset,default,106,+CYCLES=40000 +RST_DP=3 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,obs_reset,default,107,+CYCLES=30000 +RST_OBS=3 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_minimal,minimal,108,+CYCLES=30000 +CNT_READ_EVERY=5000))
# test_fwd_gap keeps the output ready, so every valid beat is measured
$(eval $(call TOP_TEST,fwd_gap,default,109,+CYCLES=60000 +GAPS=2 +LONG_GAP=6000 +BP=0 +LATENCY_ALL=1 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_full_scale,default,110,+CYCLES=20000 +AMP=32767 +FULL_SCALE=1 +CNT_READ_EVERY=5000))

# TOP-LEVEL TESTS

# REFERENCE MODEL SELF-TESTS
# They also run the top-level and solver checkers on logs made by the model.
TESTS += test_ref_model
.PHONY: build-test_ref_model test_ref_model
build-test_ref_model:
test_ref_model: build-test_ref_model
	$(PYTHON) dv/model/test_model.py

TOP_BUILD := $(BUILD)/top
TOP_TB := dv/tb/fuj_tb_pkg.sv dv/tb/fuj_tb_harness.sv dv/tb/fuj_tb_top.sv
TOP_VLT := dv/tb/fuj_tb.vlt
TOP_CHK := $(wildcard $(CHK_F))
TOP_DEPS = dv/mk/top.mk $(SIM_FLAGS) $(TOP_TB) $(TOP_VLT) $(RTL_F) $(TOP_CHK) $(wildcard rtl/*.v rtl/*.sv rtl/*.vh)

# Top-level builds run two chains, and the minimal build four. With the CFR
# in every chain, build-test_fwd_basic at eight chains took 1,495 CPU seconds
# and 1.5 GB in one compiler process, against 442 s at two chains, which alone
# would take most of the CI budget. Eight chains stay covered by lint, elab
# and test_unit_regs in CI, and by test_fwd_full in make release-check. The
# no-CFR build keeps CFR_EN = 0 with the fifth-order pair and the Farrow stage
# tested at the top.
TOP_N_CHAIN_default := 2
TOP_N_CHAIN_minimal := 4
TOP_N_CHAIN_cfr := 2
TOP_N_CHAIN_nocfr := 2
PARAMS_cfr := CFR_EN=1 FIFTH_EN=1 FARROW_EN=1
PARAMS_nocfr := CFR_EN=0 FIFTH_EN=1 FARROW_EN=1

top_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(PARAMS_$(1))))

$(TOP_BUILD)/%/obj/Vfuj_tb_top: $(TOP_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_SIM) --timescale 1ps/1ps --top-module fuj_tb_top \
	  -GN_CHAIN=$(TOP_N_CHAIN_$*) $(addprefix -G,$(PARAMS_$*)) $(TOP_VLT) -f $(RTL_F) $(addprefix -f ,$(TOP_CHK)) \
	  $(TOP_TB) --Mdir $(@D) -o Vfuj_tb_top > $(TOP_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(TOP_BUILD)/$*/build.log; exit 1; }

# A test without a case of its own in the script generator runs the basic
# script (today test_obs_reset, test_fwd_gap, test_fwd_full_scale and
# test_fwd_nocfr).
top_gen = $(if $(shell grep -s -q '"$(1)"' dv/model/gen_case.py && echo y),$(1),fwd_basic)

# $(1) test, $(2) build, $(3) seed, $(4) testbench plusargs
define TOP_TEST
TESTS += test_$(1)
.PHONY: build-test_$(1) test_$(1)
build-test_$(1): $(TOP_BUILD)/$(2)/obj/Vfuj_tb_top
test_$(1): build-test_$(1)
	@rm -rf $(TOP_BUILD)/$(1) && mkdir -p $(TOP_BUILD)/$(1)
	$(PYTHON) dv/model/gen_case.py --seed $(3) --test $(call top_gen,$(1)) \
	  --chains $(TOP_N_CHAIN_$(2)) --fifth $(call top_param,$(2),FIFTH_EN) \
	  --cfr $(call top_param,$(2),CFR_EN) --farrow $(call top_param,$(2),FARROW_EN) --out $(TOP_BUILD)/$(1)
	$(TOP_BUILD)/$(2)/obj/Vfuj_tb_top $(SIM_RUN_FLAGS) +verilator+seed+$(3) +SEED=$(3) \
	  +DIR=$(TOP_BUILD)/$(1) +REQUIRE=$(or $(TOP_REQUIRE_$(1)),$(TOP_COVER)) $(4) \
	  > $(TOP_BUILD)/$(1)/sim.log 2>&1; \
	  rc=$$$$?; cat $(TOP_BUILD)/$(1)/sim.log; exit $$$$rc
	$(PYTHON) dv/model/check_top.py $(TOP_BUILD)/$(1) --chains $(TOP_N_CHAIN_$(2)) \
	  --fifth $(call top_param,$(2),FIFTH_EN) --cfr $(call top_param,$(2),CFR_EN) \
	  --farrow $(call top_param,$(2),FARROW_EN) $(TOP_CHECK_$(1))
endef

TOP_COVER := long_gap,gap_latency,stall_longer_than_pipeline,idle_cnt_checked,stall_cnt_checked
TOP_REQUIRE_fwd_swap := $(TOP_COVER),swap_under_traffic
TOP_REQUIRE_fwd_reconfig := $(TOP_COVER),commit_under_traffic
TOP_REQUIRE_regs_map := $(TOP_COVER),counter_clear,pslverr
TOP_REQUIRE_fwd_reset := $(TOP_COVER),dp_reset_inflight,apb_wait_through_dp_reset,apb_first_cycle_dp,beat_first_cycle_dp
TOP_REQUIRE_obs_reset := $(TOP_COVER),obs_reset_inflight,apb_during_obs_reset,apb_first_cycle_obs,beat_first_cycle_obs,orx_first_cycle_obs
TOP_REQUIRE_fwd_full_scale := $(TOP_COVER),full_scale_input
TOP_REQUIRE_fwd_gap := long_gap,gap_latency,idle_cnt_checked
TOP_CHECK_fwd_gap := --exact-latency

$(eval $(call TOP_TEST,fwd_basic,default,101,+CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_swap,default,102,+CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_reconfig,default,103,+CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_bypass,default,104,+CYCLES=20000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,regs_map,default,105,+CYCLES=20000 +CNT_READ_EVERY=3000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_reset,default,106,+CYCLES=40000 +RST_DP=3 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,obs_reset,default,107,+CYCLES=30000 +RST_OBS=3 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_minimal,minimal,108,+CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
# test_fwd_gap keeps the output ready, so every valid beat is measured
$(eval $(call TOP_TEST,fwd_gap,default,109,+CYCLES=60000 +GAPS=2 +LONG_GAP=6000 +BP=0 +LATENCY_ALL=1 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_full_scale,default,110,+CYCLES=20000 +AMP=32767 +FULL_SCALE=1 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
# the register sweep again without the fifth-order pair
TOP_REQUIRE_regs_minimal := $(TOP_REQUIRE_regs_map)
$(eval $(call TOP_TEST,regs_minimal,minimal,111,+CYCLES=20000 +CNT_READ_EVERY=3000 +ADV_CHECK=1))

# WITHOUT THE CFR
# The basic script with gaps and the output always ready, so the latency of
# 44 cycles is measured on every valid beat.
TOP_REQUIRE_fwd_nocfr := long_gap,gap_latency,idle_cnt_checked
TOP_CHECK_fwd_nocfr := --exact-latency
$(eval $(call TOP_TEST,fwd_nocfr,nocfr,112,+CYCLES=30000 +GAPS=2 +LONG_GAP=3000 +BP=0 +LATENCY_ALL=1 +CNT_READ_EVERY=5000 +ADV_CHECK=1))

# REGISTER FIELDS
# Every word of the register map in the specification, read from its tables
# by the script generator, on every chain window of the build.
TOP_REQUIRE_regs_fields := $(TOP_COVER),pslverr
TOP_REQUIRE_regs_fields_minimal := $(TOP_REQUIRE_regs_fields)
$(eval $(call TOP_TEST,regs_fields,default,113,+CYCLES=20000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))
$(eval $(call TOP_TEST,regs_fields_minimal,minimal,114,+CYCLES=20000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))

# CFR TESTS
# They share the default build once it carries the CFR, and use a two-chain
# build of their own before that. Chain 1 runs stage 2 alone in
# test_cfr_peaks.
TOP_CFR_BUILD := $(if $(filter CFR_EN=1,$(PARAMS_default)),default,cfr)
TOP_CARRIER := +CARRIER=dv/tests/cases/carrier_100m.hex
TOP_REQUIRE_cfr_busy := peak_train,stall_longer_than_pipeline
TOP_REQUIRE_cfr_bu1 := peak_train,stall_longer_than_pipeline
TOP_REQUIRE_cfr_latency := long_gap,gap_latency,idle_cnt_checked
TOP_REQUIRE_cfr_regs := $(TOP_COVER),pslverr
TOP_CHECK_cfr_peaks := --cfr-min-peaks 100 --cfr-reduces
TOP_CHECK_cfr_close := --cfr-min-peaks 500 --cfr-close 500
TOP_CHECK_cfr_busy := --cfr-min-peaks 20 --cfr-peak-run 32
TOP_CHECK_cfr_bu1 := --cfr-min-peaks 20 --cfr-peak-run 32
TOP_CHECK_cfr_commit := --cfr-min-peaks 20
TOP_CHECK_cfr_latency := --cfr-min-peaks 20 --exact-latency

$(eval $(call TOP_TEST,cfr_peaks,$(TOP_CFR_BUILD),121,+CYCLES=20000 +CNT_READ_EVERY=5000 $(TOP_CARRIER) +ADV_CHECK=1))
$(eval $(call TOP_TEST,cfr_close,$(TOP_CFR_BUILD),122,+CYCLES=20000 +CNT_READ_EVERY=5000 $(TOP_CARRIER) +ADV_CHECK=1))
# a train of 32 beats with a peak each, every 33 beats, so all sixteen allocators run
$(eval $(call TOP_TEST,cfr_busy,$(TOP_CFR_BUILD),123,+CYCLES=20000 +GAPS=0 +LONG_GAP=0 +AMP=20000 +PEAK_TRAIN=33 $(TOP_CARRIER) +ADV_CHECK=1))
# peaks on both samples of a beat, with pulse energy on the end taps
$(eval $(call TOP_TEST,cfr_bu1,$(TOP_CFR_BUILD),124,+CYCLES=20000 +GAPS=0 +LONG_GAP=0 +AMP=20000 +PEAK_TRAIN=48 $(TOP_CARRIER) +ADV_CHECK=1))
$(eval $(call TOP_TEST,cfr_commit,$(TOP_CFR_BUILD),125,+CYCLES=30000 +CNT_READ_EVERY=5000 $(TOP_CARRIER) +ADV_CHECK=1))
# the output stays ready, so every valid beat is measured
$(eval $(call TOP_TEST,cfr_latency,$(TOP_CFR_BUILD),126,+CYCLES=60000 +GAPS=2 +LONG_GAP=6000 +BP=0 +LATENCY_ALL=1 +CNT_READ_EVERY=5000 $(TOP_CARRIER) +ADV_CHECK=1))
$(eval $(call TOP_TEST,cfr_regs,$(TOP_CFR_BUILD),127,+CYCLES=20000 +CNT_READ_EVERY=3000 +ADV_CHECK=1))


# FLIP_PEND WITH THE CFR
# COEF writes and STATUS reads follow each software swap and each
# reconfiguration back to back, so they fall where only the CFR still holds
# FLIP_PEND and just after its end. check_top fails the run if any of those
# windows received no access.
TOP_REQUIRE_fwd_flip_cfr := $(TOP_COVER),swap_under_traffic,commit_under_traffic,pslverr
TOP_CHECK_fwd_flip_cfr := --require-pend-windows
$(eval $(call TOP_TEST,fwd_flip_cfr,default,128,+CYCLES=30000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))

# OUTPUT STALLS AND THE LATENCY IN ADVANCING CYCLES
# Every presented beat must have seen exactly L cycles with s_axis_tready
# high since it entered, and after a stall the chain may take no input until
# its output buffer is empty. fwd_stall_single keeps every input beat valid
# and drops m_axis_tready for single cycles between long ready runs.
TOP_REQUIRE_fwd_stall_single := single_stall,drain_after_stall,stall_longer_than_pipeline
TOP_REQUIRE_fwd_stall_random := single_stall,drain_after_stall,stall_longer_than_pipeline,long_gap
TOP_REQUIRE_fwd_stall_nocfr := $(TOP_REQUIRE_fwd_stall_single)
$(eval $(call TOP_TEST,fwd_stall_single,default,129,+CYCLES=30000 +GAPS=0 +LONG_GAP=0 +BP=3 +ADV_CHECK=1))
$(eval $(call TOP_TEST,fwd_stall_random,default,130,+CYCLES=30000 +BP=1 +ADV_CHECK=1 +CNT_READ_EVERY=5000))
$(eval $(call TOP_TEST,fwd_stall_nocfr,nocfr,131,+CYCLES=30000 +GAPS=0 +LONG_GAP=0 +BP=3 +ADV_CHECK=1))

# AIMED COMMITS
# Continuous input, the output ready and accesses back to back, so that the
# script lands on known beats. check_top fails the run when an aimed case
# was not reached.
TOP_REQUIRE_fwd_commit_wait := commit_under_traffic
TOP_CHECK_fwd_commit_wait := --require-aimed 5
$(eval $(call TOP_TEST,fwd_commit_wait,default,132,+CYCLES=20000 +GAPS=0 +LONG_GAP=0 +BP=0 +ADV_CHECK=1))
TOP_REQUIRE_fwd_reconfig_pend := commit_under_traffic,swap_under_traffic,pslverr
TOP_CHECK_fwd_reconfig_pend := --require-aimed 0,1,2,3,4
$(eval $(call TOP_TEST,fwd_reconfig_pend,default,133,+CYCLES=20000 +GAPS=0 +LONG_GAP=0 +BP=0 +ADV_CHECK=1))

# EIGHT CHAINS WITH THE CFR
# The default build at full size, with the basic script on every chain. It
# runs in make release-check only, because its compile alone takes about 25
# CPU minutes.
TOP_N_CHAIN_full := 8
PARAMS_full := $(PARAMS_default)
RELEASE_ONLY += test_fwd_full
$(eval $(call TOP_TEST,fwd_full,full,134,+CYCLES=20000 +CNT_READ_EVERY=5000 +ADV_CHECK=1))

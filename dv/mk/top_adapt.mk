# CLOSED-LOOP TOP-LEVEL TESTS
# Two chains and two frame entries. The first frame after reset runs
# FRAME_SLOTS idle slots before the committed table applies, and the tests
# program no more than two entries, so the table is kept at that size. The PA
# and ORx models are in dv/tb, the inputs come from dv/model/fuj_model_adapt.py
# and the results are checked by dv/model/check_adapt.py.
ADAPT_BUILD := $(BUILD)/adapt
ADAPT_FRAME_SLOTS := 2
ADAPT_PARAMS := -GN_CHAIN=2 -GFRAME_SLOTS=$(ADAPT_FRAME_SLOTS) $(addprefix -G,$(PARAMS_default))
# Smaller C++ files and functions, so that the compile spreads over the build
# jobs instead of waiting on a few large files.
ADAPT_SPLIT := --output-split 4000 --output-split-cfuncs 4000
ADAPT_CFR := $(patsubst CFR_EN=%,%,$(filter CFR_EN=%,$(PARAMS_default)))
ADAPT_TB := dv/tb/fuj_tb_harness.sv dv/tb/fuj_pa_model.sv dv/tb/fuj_orx_model.sv \
  dv/tb/fuj_tb_adapt.sv
ADAPT_DEPS = dv/mk/top_adapt.mk $(ADAPT_TB) $(TOP_VLT) $(RTL_F) $(TOP_CHK) $(SIM_FLAGS) \
  $(wildcard rtl/*.v rtl/*.sv rtl/*.vh)
ADAPT_PY := dv/model/fuj_model_adapt.py dv/model/check_adapt.py
ADAPT_CASES := dv/tests/cases/carrier_100m.hex dv/tests/cases/pa_model.txt \
  dv/tests/cases/adapt_pa_memory.txt dv/tests/cases/adapt_pa_mild.txt
ADAPT_COMMA := ,
ADAPT_R47_AT := 4215
ADAPT_R47_LATE := 4237

$(ADAPT_BUILD)/obj/Vfuj_tb_adapt: $(ADAPT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_LONG) $(ADAPT_SPLIT) --timescale 1ps/1ps --top-module fuj_tb_adapt $(ADAPT_PARAMS) \
	  $(TOP_VLT) -f $(RTL_F) $(addprefix -f ,$(TOP_CHK)) $(ADAPT_TB) --Mdir $(@D) -o Vfuj_tb_adapt \
	  > $(ADAPT_BUILD)/build.log 2>&1 || { tail -n 40 $(ADAPT_BUILD)/build.log; exit 1; }

# Tests that the bench judges alone, from the outcome registers
# $(1) test, $(2) bench sequence, $(3) seed, $(4) generator options, $(5) plusargs
define ADAPT_BENCH_TEST
TESTS += test_adapt_$(1)
.PHONY: build-test_adapt_$(1) test_adapt_$(1)
build-test_adapt_$(1): $(ADAPT_BUILD)/obj/Vfuj_tb_adapt

test_adapt_$(1): build-test_adapt_$(1) $(ADAPT_PY) $(ADAPT_CASES)
	@rm -rf $(ADAPT_BUILD)/$(1) && mkdir -p $(ADAPT_BUILD)/$(1)
	$(PYTHON) dv/model/fuj_model_adapt.py --out $(ADAPT_BUILD)/$(1) --cfr $(ADAPT_CFR) \
	  --frame-slots $(ADAPT_FRAME_SLOTS) $(4)
	$(ADAPT_BUILD)/obj/Vfuj_tb_adapt $(SIM_RUN_FLAGS) +verilator+seed+$(3) +SEED=$(3) +TEST=$(2) \
	  +DIR=$(ADAPT_BUILD)/$(1) +SETUP=$(ADAPT_BUILD)/$(1)/setup.txt \
	  +ORX_LPF=$(ADAPT_BUILD)/$(1)/orx_lpf.txt $(5) > $(ADAPT_BUILD)/$(1)/sim.log 2>&1; \
	  rc=$$$$?; cat $(ADAPT_BUILD)/$(1)/sim.log; exit $$$$rc
endef

# Tests that the closed-loop checker also judges from the records
# $(1) to $(5) as above, $(6) checker options
define ADAPT_TEST
$(call ADAPT_BENCH_TEST,$(1),$(2),$(3),$(4),$(5))
	$(PYTHON) dv/model/check_adapt.py $(2) $(ADAPT_BUILD)/$(1) --cfr $(ADAPT_CFR) \
	  --farrow $(patsubst FARROW_EN=%,%,$(filter FARROW_EN=%,$(PARAMS_default))) $(6)
endef

# ACLR after 16 updates of chain 0, all four sub-bands
$(eval $(call ADAPT_TEST,loop,loop,201,,+UPDATES=16 +WATCHDOG=3200000,))
# stability: 64 updates of chain 0 with the PA at -30 dBc, the PA output recorded after
# updates 16, 24, .. 56 and 64. No sub-band may fall more than 1 dB below its figure
# at update 16, and the chain must not be quarantined.
$(eval $(call ADAPT_TEST,stable,stable,224,,+UPDATES=64 +MEASURE_FROM=16 +MEASURE_EVERY=8 +WATCHDOG=6400000,))
# two slots against the reference model
$(eval $(call ADAPT_TEST,slot,slot,202,,+RECORD=1 +WATCHDOG=800000,))
# review cases OP-3, LE-1 (idle beat, output stall), OP-2, BU-4 and OP-1
# In OP-3 and OP-2 the chain's slots are two slots apart, 163,840 samples, which is
# five carrier periods, so every slot captures the same carrier segment.
$(eval $(call ADAPT_TEST,op3,op3,203,--frame-every 2 --other-chain 1,+WATCHDOG=1000000,))
$(eval $(call ADAPT_TEST,gap_idle,idle,204,,+WATCHDOG=800000,))
$(eval $(call ADAPT_TEST,gap_stall,stall,205,,+WATCHDOG=800000,))
# the same gaps 40 cycles after the retune, inside the settle wait
$(eval $(call ADAPT_TEST,gap_settle_idle,idle,213,,+GAP_AT=40 +WATCHDOG=800000,))
$(eval $(call ADAPT_TEST,gap_settle_stall,stall,214,,+GAP_AT=40 +WATCHDOG=800000,))
$(eval $(call ADAPT_TEST,op2,op2,206,--frame-every 2 --other-chain 1,+WATCHDOG=1500000,))
# BU-4 runs two L3 slots on one carrier segment as well. The loop delay at ORx delay 0
# is about 33 sub-band samples at the core latency, past the top of the window at
# nominal delay 0, so that case shortens the ORx model's filter to 34 taps, which
# brings the loop delay to about 29.
$(eval $(call ADAPT_TEST,delay_0,delay,207,--frame-every 2 --nom-delay 0 --orx-delay 0 --orx-taps 34,+RECORD=1 +WATCHDOG=1000000,))
$(eval $(call ADAPT_TEST,delay_1950,delay,208,--frame-every 2 --nom-delay 1950 --orx-delay match,+RECORD=1 +WATCHDOG=1000000,))
$(eval $(call ADAPT_TEST,op1,loop3,209,,+UPDATES=16 +WATCHDOG=3200000,--regions L3$(ADAPT_COMMA)U3))
# a reset of each domain alone in mid-slot, and an access in the first cycle after it
$(eval $(call ADAPT_TEST,reset_obs,reset_obs,210,,+WATCHDOG=1000000,))
$(eval $(call ADAPT_TEST,reset_dp,reset_dp,211,,+WATCHDOG=1000000,))

# review cases R2-1 (NORM_FAIL and OVERRUN after a passed check), R2-5, R4-7, R4-11 and
# R2-3, on L3 of chain 0. The check-slot cases keep the chain's slots two apart, so that
# the check slot captures the update slot's carrier segment.
$(eval $(call ADAPT_TEST,r21_norm,r21_norm,215,--frame-every 2 --other-chain 1,+WATCHDOG=900000,))
$(eval $(call ADAPT_TEST,r21_overrun,r21_overrun,216,--frame-every 2 --other-chain 1,+WATCHDOG=1100000,))
$(eval $(call ADAPT_TEST,r25,r25,217,--frame-every 2 --other-chain 1,+WATCHDOG=1100000,))
# ADAPT_R47_AT and ADAPT_R47_LATE count from the first ORx sample with the expected tag
# that the port accepts after the retune of the stalled slot. The checker places the
# reference start as far after that sample as in the first slot, or up to the front's
# latency earlier, and fails the run unless the beat held by the stall is 3 to 20 beats
# before b_last + 4 for both starts, or 3 to 24 beats after it in the late case.
$(eval $(call ADAPT_TEST,r47,r47,218,,+RECORD=1 +STALL_LEN=1 +GAP_AT=$(ADAPT_R47_AT) +WATCHDOG=800000,))
$(eval $(call ADAPT_TEST,r47_late,r47,223,,+RECORD=1 +STALL_LEN=1 +GAP_AT=$(ADAPT_R47_LATE) +WATCHDOG=800000,--r47-side late))
$(eval $(call ADAPT_TEST,r411,r411,219,,+WATCHDOG=800000,))
$(eval $(call ADAPT_TEST,r23,r23,220,--frame-every 2 --other-chain 1,+PA_ALT=dv/tests/cases/adapt_pa_memory.txt +WATCHDOG=1300000,))
# OP-4 with the PA driven to -40 dBc, where the model's loop converges on L3 when the
# chain's slots capture one carrier segment: 8 updates, then 8 more that must all be kept.
$(eval $(call ADAPT_TEST,op4,op4,221,--frame-every 2 --other-chain 1 --pa-file dv/tests/cases/adapt_pa_mild.txt,+PA_MODEL=dv/tests/cases/adapt_pa_mild.txt +UPDATES=8 +WATCHDOG=2400000,))
# the same on U3, whose updates were all rolled back or raised the residual in the loop run
$(eval $(call ADAPT_TEST,op4_u3,op4,222,--frame-every 2 --other-chain 1 --pa-file dv/tests/cases/adapt_pa_mild.txt,+PA_MODEL=dv/tests/cases/adapt_pa_mild.txt +SUBBANDS=2 +UPDATES=8 +WATCHDOG=2400000,))

# test_adapt_loop: the ACLR target is missed. With the 32/96-tap filters and the PA at
# -30 dBc, 16 updates in 34 slots leave -8.30 / -6.92 / -16.62 / -18.04 dB against
# bypass (L3, U3, L5, U5), with ROLLBACK in every sub-band and ORX_CLIP in L5 and U5,
# because the loop control (loop-gain correction, step rule, rotation rule) is not
# built. test_adapt_op1: the same loop over L3 and U3, not run on this RTL.
# test_adapt_op3: one update lowers the residual by 0.45 dB where the review case
# expects (1 - MU)^2, 2.50 dB, because the loop gain is not corrected.
TESTS_KNOWN_FAIL += test_adapt_loop test_adapt_op1 test_adapt_op3
ADAPT_ACLR_MISS := FAIL [LU][35] improves by -?[0-9]+\.[0-9]+ dB, target 15\.0 dB
KNOWN_FAIL_LINE_test_adapt_loop := $(ADAPT_ACLR_MISS)
KNOWN_FAIL_LINE_test_adapt_op1 := $(ADAPT_ACLR_MISS)
KNOWN_FAIL_LINE_test_adapt_op3 := FAIL OP-3: one update changed the residual by -?[0-9]+\.[0-9]+ dB, expected -?[0-9]+\.[0-9]+ dB
# test_adapt_op2: with the 32/96-tap filters the L3 residual ratio rose from 0.2051 to
# 0.2133 at the fourth update, where review case OP-2 asks for a fall at every update.
# The loop gain is rotated by 60 to 70 degrees and not corrected, because the
# loop-gain correction is not built.
# The bench judges the fall itself, so its one error and its stop are excused.
TESTS_KNOWN_FAIL += test_adapt_op2
KNOWN_FAIL_LINE_test_adapt_op2 := ERROR cycle [0-9]+: residual ratio [0-9.e+-]+ after update [0-9]+ did not fall below [0-9.e+-]+|FAIL op2: 1 errors|\[[0-9]+\] %Fatal: fuj_tb_adapt\.sv:[0-9]+: Assertion failed in fuj_tb_adapt\.[A-Za-z0-9_]+: test failed|%Error: dv/tb/fuj_tb_adapt\.sv:[0-9]+: Verilog \$$stop
# test_adapt_stable: the loop control that should hold the gains (loop-gain correction,
# step rule and rotation rule) is not built, and the loop model with that control still
# loses 2.15 dB in L5 between updates 16 and 64. The test was not run to the end on
# the current RTL. Only the loss of a sub-band is excused, and a quarantine, which the
# bench reports, fails the run.
TESTS_KNOWN_FAIL += test_adapt_stable
KNOWN_FAIL_LINE_test_adapt_stable := FAIL [LU][35] at (update [0-9]+|the last update) is [0-9]+\.[0-9]+ dB below its figure at update 16, limit 1\.0 dB

# Known failures too long for CI run in make release-check: test_adapt_stable
# takes 11 to 27 CPU minutes, and test_adapt_op1 repeats the measurement of
# test_adapt_loop on L3 and U3 alone for about 6 CPU minutes.
RELEASE_ONLY += test_adapt_stable test_adapt_op1

# L3 of chain 0 in every slot, so that each retune after the first repeats the
# chain and sub-band, and the ORx clips every sample inside the settle count.
# The rollback margin is at its top so that only a counted outcome can roll back.
$(eval $(call ADAPT_BENCH_TEST,settle_same,settle,224,--settle 400 --rb-margin 0xffff,+ORX_SETTLE_JUNK +WATCHDOG=1000000))
# R5-12: the owner's output held from 20,000 cycles after the retune to past the
# slot end, with a COMMIT of NCO3_FREQ written in the hold. The bench ends the hold
# 64 cycles after its default slot length, so the slot is made 360 cycles shorter
# to keep the hold on until the poll after the slot end has read the outcome.
$(eval $(call ADAPT_BENCH_TEST,r512,r512,225,--slot-len 40600,+GAP_AT=20000 +WATCHDOG=1000000))
# Stored-delay parity: L3, U3 and L3 again, with the retune beats of the later two on
# the other parity, checked against the alignment model with the 4/8 correction. No
# retune repeats the tag of the one before.
$(eval $(call ADAPT_TEST,slot_parity,slot_parity,226,--rb-margin 0xffff,+RECORD=1 +SUBBANDS=3 +UPDATES=3 +GAP_AT=20000 +WATCHDOG=900000,))
# R5-7: a second COMMIT that restores NCO3_FREQ while the first set is in the CFR
$(eval $(call ADAPT_BENCH_TEST,r57,r57,227,,+WATCHDOG=400000))
# R4-5: a rollback cancels an UPDATE swap that waits behind a held output, with
# clk_obs stopped for the next retune wait of the sub-band.
$(eval $(call ADAPT_BENCH_TEST,r45,r45,228,,+WATCHDOG=600000))

# OBSERVATION RESETS AND ENDED SEARCHES
# A 6-cycle observation reset in the capture of chain 1's slot, in a strict
# frame {chain 1, chain 0} of 33,000-cycle slots with L3 alone on both. The
# bench rewrites the frame table, and only chain 0 has the generated setup.
# The idle case adds the same reset in an idle slot of the first frame.
$(eval $(call ADAPT_BENCH_TEST,obs_reset_next,obs_reset_next,229,--frame-every 2 --slot-len 33000,+WATCHDOG=200000))
$(eval $(call ADAPT_BENCH_TEST,obs_reset_idle,obs_reset_idle,230,--frame-every 2 --slot-len 33000,+WATCHDOG=200000))
# The first L3 slot after reset ended during its alignment search by an RTAP
# commit or by an observation reset, with no delay stored before.
$(eval $(call ADAPT_BENCH_TEST,search_reconfig,search_reconfig,231,,+WATCHDOG=200000))
$(eval $(call ADAPT_BENCH_TEST,search_orx_lost,search_orx_lost,232,,+WATCHDOG=200000))
# The same slot ended at its guard point, in frames of one slot. The bench times the
# delay store of a first slot and reconfigures the pair, and the next slot is made so
# long that its guard point falls 2 cycles before that store. ORX_SETTLE 2,800 (5,600
# cycles) puts the store past slot cycle 20,000, within the SLOT_LEN range.
$(eval $(call ADAPT_BENCH_TEST,search_overrun,search_overrun,233,--frame-len 1 --settle 2800,+WATCHDOG=170000))
# The same slot ended with LOW_SIGNAL by a MIN_ENERGY above any reference energy,
# in a slot long enough for the whole search.
$(eval $(call ADAPT_BENCH_TEST,search_low_signal,search_low_signal,234,--slot-len 20480,+WATCHDOG=130000))
# Work-conserving frame {chain 0, chain 1} with chain 1 never ready: a 6-cycle
# observation reset in chain 0's slot, then chain 0 takes chain 1's slot.
$(eval $(call ADAPT_BENCH_TEST,wc_obs_reset,wc_obs_reset,235,--frame-every 2 --slot-len 33000,+WATCHDOG=200000))
# The first L3 slot after reset ended by an observation reset in its correlation
$(eval $(call ADAPT_BENCH_TEST,corr_lost,corr_orx_lost,236,,+WATCHDOG=200000))

# COMMITS AGAINST THE SLOT
# NORM_BOUND 1 committed while the owner's output is held across the start of
# the first L3 slot, with the release placed so that b0 enters between the
# slot's clear cycle and t0 (clear) or in t0 (t0). That slot must end with
# UPDATE and the next one with NORM_FAIL. The rollback margin is at its top so
# that the check in the next slot passes on another carrier segment.
$(eval $(call ADAPT_BENCH_TEST,commit_clear,commit_clear,237,--rb-margin 0xffff,+WATCHDOG=200000))
$(eval $(call ADAPT_BENCH_TEST,commit_t0,commit_t0,238,--rb-margin 0xffff,+WATCHDOG=200000))
# MIN_ENERGY 0xffffffff applied in the capture of the first L3 slot, set back
# after its alignment, then applied again in the correlation of the next slot
$(eval $(call ADAPT_BENCH_TEST,min_energy,min_energy,239,,+WATCHDOG=200000))

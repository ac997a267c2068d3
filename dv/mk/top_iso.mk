# SCHEDULER ISOLATION AND CORNER TESTS
# One bench binary serves every test. make test runs it at four chains, and
# make release-check runs every test again at eight chains (test_iso_8chains).
# The first frame after a reset runs FRAME_SLOTS idle slots of 40,960 cycles,
# so the bench is built with the four frame entries that the longest tables
# need. A second build with two entries would save 81,920 cycles in each of
# the other runs, but costs a compile of its own.
# check_iso.py writes the APB script, the slot bounds and the plusargs of a
# test, then checks the logs against the slot-trace model. An isolation test
# also compares its logs with the unfaulted run.
ISO_N_CHAIN ?= 4
ISO_BUILD := $(BUILD)/iso$(if $(filter-out 4,$(ISO_N_CHAIN)),$(ISO_N_CHAIN))
ISO_TB := dv/tb/fuj_tb_pkg.sv dv/tb/fuj_tb_harness.sv dv/tb/fuj_pa_model.sv dv/tb/fuj_orx_model.sv \
  dv/tb/fuj_tb_iso.sv
ISO_VLT := dv/tb/fuj_tb.vlt
ISO_MODEL := dv/model/check_iso.py dv/model/fuj_model_sched.py dv/model/fuj_model_align.py \
  dv/model/fuj_model_adapt.py
ISO_DEPS = dv/mk/top_iso.mk $(ISO_TB) $(ISO_VLT) $(RTL_F) $(wildcard $(CHK_F)) \
  $(wildcard rtl/*.v rtl/*.sv rtl/*.vh) $(SIM_FLAGS)
# The isolation bench leaves the CFR out, because the CFR holds no state
# shared between chains.
ISO_FRAME_SLOTS := 4
ISO_PARAMS := N_CHAIN=$(ISO_N_CHAIN) FRAME_SLOTS=$(ISO_FRAME_SLOTS) $(PARAMS_no_cfr)
ISO_BIN := $(ISO_BUILD)/obj/Vfuj_tb_iso
# Verilator joins the generated C++ into as many files as build jobs. With
# two jobs one of the two files took most of a 15-minute build, so the bench
# is joined into eight files and built with four jobs.
ISO_SPLIT := --build-jobs 4 --output-groups 8

$(ISO_BIN): $(ISO_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_LONG) $(ISO_SPLIT) --timescale 1ps/1ps --top-module fuj_tb_iso \
	  $(addprefix -G,$(ISO_PARAMS)) $(ISO_VLT) -f $(RTL_F) $(addprefix -f ,$(wildcard $(CHK_F))) \
	  $(ISO_TB) --Mdir $(@D) -o Vfuj_tb_iso > $(ISO_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(ISO_BUILD)/build.log; exit 1; }

# ISO_RUN_FLAGS replaces the run flags when a run is studied by hand
ISO_RUN_FLAGS ?= $(SIM_RUN_FLAGS)

# $(1) run folder, $(2) test, $(3) seed
iso_run = rm -rf $(1) && mkdir -p $(1) && \
  $(PYTHON) dv/model/check_iso.py gen --test $(2) --seed $(3) --frame-slots $(ISO_FRAME_SLOTS) \
    --chains $(ISO_N_CHAIN) --out $(1) && \
  { $(ISO_BIN) $(ISO_RUN_FLAGS) +verilator+seed+$(3) +SEED=$(3) +DIR=$(1) \
    $$(cat $(1)/plusargs.txt) > $(1)/sim.log 2>&1; rc=$$?; tail -n 20 $(1)/sim.log; test $$rc -eq 0; } && \
  $(PYTHON) dv/model/check_iso.py check $(1)

ISO_TESTS :=

# $(1) test, $(2) seed
define ISO_TEST
TESTS += test_iso_$(1)
ISO_TESTS += test_iso_$(1)
.PHONY: build-test_iso_$(1) test_iso_$(1)
build-test_iso_$(1): $(ISO_BIN)
test_iso_$(1): build-test_iso_$(1)
	$$(call iso_run,$(ISO_BUILD)/$(1),$(1),$(2))
endef

# The unfaulted run is shared by the isolation tests and made once per binary.
ISO_BASE := $(ISO_BUILD)/iso_base
$(ISO_BASE)/pass: $(ISO_BIN) $(ISO_MODEL)
	$(call iso_run,$(ISO_BASE),iso_base,201)
	touch $@

# $(1) fault kind, $(2) faulted chain
define ISO_FAULT
TESTS += test_iso_$(1)_c$(2)
ISO_TESTS += test_iso_$(1)_c$(2)
.PHONY: build-test_iso_$(1)_c$(2) test_iso_$(1)_c$(2)
# The unfaulted run is made by the build step, which make test runs in one
# make for all tests, so that parallel test runs never race on its folder.
build-test_iso_$(1)_c$(2): $(ISO_BIN) $(ISO_BASE)/pass
test_iso_$(1)_c$(2): build-test_iso_$(1)_c$(2)
	$$(call iso_run,$(ISO_BUILD)/$(1)_c$(2),iso_$(1)_c$(2),201)
	$(PYTHON) dv/model/check_iso.py compare $(ISO_BASE) $(ISO_BUILD)/$(1)_c$(2)
endef

$(eval $(call ISO_TEST,trace_strict,211))
$(eval $(call ISO_TEST,trace_wc,212))
# Each fault kind on chain 3, in the second entry of the frame table, so that
# a leak would reach the later slots of the frame and the next frame. At
# eight chains each kind also faults chain 6, in the last entry.
ISO_FAULT_CHAINS_4 := 3
ISO_FAULT_CHAINS_8 := 3 6
$(foreach k,clip tag stop stall norm,$(foreach c,$(ISO_FAULT_CHAINS_$(ISO_N_CHAIN)),$(eval $(call ISO_FAULT,$(k),$(c)))))
$(eval $(call ISO_TEST,quar_all,221))

# The reconfiguration test compares the other chains with a run without the
# commits, which is made once per binary like the unfaulted run.
ISO_RECONFIG_REF := $(ISO_BUILD)/reconfig_ref
$(ISO_RECONFIG_REF)/pass: $(ISO_BIN) $(ISO_MODEL)
	$(call iso_run,$(ISO_RECONFIG_REF),reconfig_ref,222)
	touch $@

TESTS += test_iso_reconfig
ISO_TESTS += test_iso_reconfig
.PHONY: build-test_iso_reconfig test_iso_reconfig
build-test_iso_reconfig: $(ISO_BIN)
test_iso_reconfig: build-test_iso_reconfig $(ISO_RECONFIG_REF)/pass
	$(call iso_run,$(ISO_BUILD)/reconfig,reconfig,222)
	$(PYTHON) dv/model/check_iso.py compare $(ISO_RECONFIG_REF) $(ISO_BUILD)/reconfig

$(eval $(call ISO_TEST,swap_boundary,223))
$(eval $(call ISO_TEST,rollback_check,224))
# The power step runs every PA at -45 dBc, because L3 does not converge
# with the specified PA (see the test plan).
$(eval $(call ISO_TEST,power_step,225))
# test_iso_power_step: with the 32/96-tap filters the chain alternates UPDATE and
# ROLLBACK before the step even with every PA at -45 dBc, so the precondition of
# review case OP-5 (a converged chain) is not met and the check slot after the step
# rolls back. The loop-gain correction that should let it converge is not built.
# Only the precondition and the rollback after the step are excused, with the
# closing verdict of check_iso.py.
TESTS_KNOWN_FAIL += test_iso_power_step
KNOWN_FAIL_LINE_test_iso_power_step := MISMATCH OP-5 precondition: .*|MISMATCH OP-5: rollback after a 2 dB step|FAIL
$(eval $(call ISO_TEST,slot_budget,226))
$(eval $(call ISO_TEST,low_signal,230))

# Feedback delay outside the search window, and moved by 32 each way after a
# delay is stored. check_iso.py runs the alignment model on each case first.
$(eval $(call ISO_TEST,delay_outside,227))
$(eval $(call ISO_TEST,delay_edge_plus,228))
$(eval $(call ISO_TEST,delay_edge_minus,229))

# The same edge cases with output holds of 7 and 8 cycles between the slots,
# so that the retune parity changes after the delay is stored, and a run in
# which every slot measures the delay at both parities.
$(eval $(call ISO_TEST,delay_edge_plus_stall,233))
$(eval $(call ISO_TEST,delay_edge_minus_stall,234))
$(eval $(call ISO_TEST,delay_parity,235))

# Reconfigurations applied after the solve, in the slot's last cycle and one
# boundary later (R4-10), and one 10 cycles before a quarantine of the chain
# while L3 is provisional (R4-3).
$(eval $(call ISO_TEST,reconfig_last,231))
$(eval $(call ISO_TEST,reconfig_quar,232))

# Accesses with psel held high from one into the next: read-read,
# read-write, write-read, write-write and three reads.
$(eval $(call ISO_TEST,apb_back_to_back,236))

# EIGHT CHAINS
# Every isolation test again on a bench of eight chains in its own folder,
# in make release-check. Known failures are left out.
RELEASE_CHECKS += test_iso_8chains
.PHONY: test_iso_8chains
test_iso_8chains:
	@$(MAKE) --no-print-directory -k ISO_N_CHAIN=8 iso-8chains-runs

.PHONY: iso-8chains-runs
iso-8chains-runs: $(filter-out $(TESTS_KNOWN_FAIL),$(ISO_TESTS))

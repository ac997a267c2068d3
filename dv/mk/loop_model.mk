# LOOP-CONTROL REFERENCE
# Self-test of the loop-control reference and of the stability checker on
# hand-worked cases.
TESTS += test_loop_ref_model
.PHONY: build-test_loop_ref_model test_loop_ref_model
build-test_loop_ref_model:
test_loop_ref_model: build-test_loop_ref_model
	$(PYTHON) dv/model/test_model_loop.py

# Start-phase, ORx-seed and carrier sweep of the loop control in the
# closed-loop model, outside CI. Each case is one closed_loop.py run of 64
# slots with the programmed loop settings of the ACLR model targets, about
# 25 s of CPU, two at a time, so the default 90 cases take about 20 minutes.
# Carriers other than seed 1 are drawn by gen_carrier.py into the build
# folder.
LOOP_SWEEP_DIR := $(BUILD)/loop_sweep
LOOP_SWEEP_ARGS ?= --carrier-seeds 1,2,3 --seeds 1,2,3 --start-slots 0,1 \
  --start-offsets 0,1,1024,2048,3072

.PHONY: loop_sweep
loop_sweep:
	@mkdir -p $(LOOP_SWEEP_DIR)
	$(PYTHON) dv/model/loop_sweep.py --out $(LOOP_SWEEP_DIR) $(LOOP_SWEEP_ARGS) -- $(ACLR_MODEL_LOOP)

# Update schedules and loop-gain models of the loop study, outside CI. Every
# case runs 64 slots of one chain and forks at slot 32 into a run with the PA
# held and one with the drive 1 dB higher (15 cases, about 90 s of CPU each,
# two at a time). The study targets fail only if a case does not run. Their
# tables are the result, and none of them checks the 15 dB target.
LOOP_SCHEDULE_DIR := $(BUILD)/loop_schedule
LOOP_SCHEDULE_ARGS := --carrier $(ACLR_MODEL_CARRIER) --pa-file $(ACLR_MODEL_PA) $(ACLR_MODEL_NCO)

.PHONY: loop_schedule_study loop_schedule_reference
loop_schedule_study:
	@mkdir -p $(LOOP_SCHEDULE_DIR)
	$(PYTHON) dv/model/loop_schedule.py $(LOOP_SCHEDULE_ARGS) --study --out $(LOOP_SCHEDULE_DIR)/study

# What a loop could reach with the exact Jacobian, which the block cannot
# measure: Gauss-Newton on the loop's own error of L3 and U3, and Newton on
# the fit, which is where a loop that drives its fit to zero ends, and
# Gauss-Newton on the b1 taps alone. The ORx noise is off, because all three
# take finite differences between captures.
loop_schedule_reference:
	@mkdir -p $(LOOP_SCHEDULE_DIR)
	$(PYTHON) dv/model/loop_schedule.py $(LOOP_SCHEDULE_ARGS) --subbands L3,U3 --orx-noise -200 --error-newton 3 \
	  --out $(LOOP_SCHEDULE_DIR)/error_newton
	$(PYTHON) dv/model/loop_schedule.py $(LOOP_SCHEDULE_ARGS) --subbands L3,U3 --orx-noise -200 --fixed-point 2 \
	  --out $(LOOP_SCHEDULE_DIR)/fixed_point
	$(PYTHON) dv/model/loop_schedule.py $(LOOP_SCHEDULE_ARGS) --subbands L3,U3 --orx-noise -200 --error-newton 4 \
	  --orders 1 --out $(LOOP_SCHEDULE_DIR)/error_newton_b1

# Projected steps of the b1 taps with a 12 x 4 gain, exact, measured in probe
# slots or measured before the counted slots (12 cases, up to three minutes
# of CPU each, two at a time).
.PHONY: loop_schedule_projected
loop_schedule_projected:
	@mkdir -p $(LOOP_SCHEDULE_DIR)
	$(PYTHON) dv/model/loop_schedule.py $(LOOP_SCHEDULE_ARGS) --study --projected \
	  --out $(LOOP_SCHEDULE_DIR)/projected

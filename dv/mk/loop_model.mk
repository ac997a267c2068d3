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

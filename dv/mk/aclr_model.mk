# Closed-loop ACLR runs of the reference model, one chain. test_aclr_model
# runs the design as specified and built: the 32- and 96-tap filters with the
# present loop rules, 16 updates of the chain. test_aclr_model_loop_control
# runs the planned loop control (not in the RTL) with both NCOs moved
# toward the carrier and MU programmed to 0.25, 64 slots, and checks the
# improvement after the 16th and the stability from the 16th to the 64th.
TESTS += test_aclr_model test_aclr_model_loop_control

# With the published class-AB PA at -30 dBc both runs miss the improvement
# target in every sub-band, for the reasons given in the loop study.
TESTS_KNOWN_FAIL += test_aclr_model test_aclr_model_loop_control
ACLR_MODEL_MISS := FAIL improvement under 15\.0 dB in [LU][35](, [LU][35])*
KNOWN_FAIL_LINE_test_aclr_model := $(ACLR_MODEL_MISS)
KNOWN_FAIL_LINE_test_aclr_model_loop_control := $(ACLR_MODEL_MISS)

ACLR_MODEL_DIR := $(BUILD)/aclr_model
ACLR_MODEL_PY := dv/model/closed_loop.py dv/model/aclr.py dv/model/pa_model.py \
  dv/model/orx_model.py dv/model/gen_carrier.py dv/model/fuj_model.py
ACLR_MODEL_CARRIER := dv/tests/cases/carrier_100m.hex
ACLR_MODEL_PA := dv/tests/cases/pa_model.txt
ACLR_MODEL_ARGS := --carrier $(ACLR_MODEL_CARRIER) --pa-file $(ACLR_MODEL_PA)

# Programmed settings of the planned loop control: both NCOs moved toward the
# carrier, the ORx kept on the region centres. The regenerated terms then need
# an offset NCO that the RTL does not have.
ACLR_MODEL_NCO := --f3 85e6 --f5 190e6 --orx-centre
ACLR_MODEL_LOOP := --loop-control --mu 0x2000

$(ACLR_MODEL_DIR)/inputs.stamp: $(ACLR_MODEL_PY) $(ACLR_MODEL_CARRIER) $(ACLR_MODEL_PA)
	@mkdir -p $(ACLR_MODEL_DIR)
	@touch $@

.PHONY: build-test_aclr_model test_aclr_model aclr_model_study
.PHONY: build-test_aclr_model_loop_control test_aclr_model_loop_control
build-test_aclr_model build-test_aclr_model_loop_control: $(ACLR_MODEL_DIR)/inputs.stamp

test_aclr_model: build-test_aclr_model
	$(PYTHON) dv/model/gen_carrier.py --check $(ACLR_MODEL_CARRIER)
	$(PYTHON) dv/model/pa_model.py --carrier $(ACLR_MODEL_CARRIER) --check $(ACLR_MODEL_PA)
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) --out $(ACLR_MODEL_DIR)/specification

test_aclr_model_loop_control: build-test_aclr_model_loop_control
	$(PYTHON) dv/model/gen_carrier.py --check $(ACLR_MODEL_CARRIER)
	$(PYTHON) dv/model/pa_model.py --carrier $(ACLR_MODEL_CARRIER) --check $(ACLR_MODEL_PA)
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) $(ACLR_MODEL_NCO) \
	  $(ACLR_MODEL_LOOP) --stability 64 --trace --out $(ACLR_MODEL_DIR)/loop_control

# The planned loop control started at eight offsets over one carrier period
# with two ORx noise seeds, outside CI (about five minutes on two cores).
# Fails if any case misses the stability limit from the 16th to the 64th
# update. The 15 dB target is not checked here.
.PHONY: aclr_model_sweep
aclr_model_sweep: $(ACLR_MODEL_DIR)/inputs.stamp
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) $(ACLR_MODEL_NCO) \
	  $(ACLR_MODEL_LOOP) --stability 64 --sweep --out $(ACLR_MODEL_DIR)/sweep

# Loop gains and every ceiling and loop case of the loop study, in make
# release-check only (about twenty minutes on two cores).
RELEASE_CHECKS += aclr_model_study
aclr_model_study: $(ACLR_MODEL_DIR)/inputs.stamp
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) --loop-gain
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) $(ACLR_MODEL_NCO) --loop-gain
	$(PYTHON) dv/model/closed_loop.py $(ACLR_MODEL_ARGS) --study --out $(ACLR_MODEL_DIR)/study

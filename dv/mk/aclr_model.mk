# Closed-loop ACLR run of the reference model: one chain, 16 slots per
# linearized sub-band, against the 15 dB improvement target.
TESTS += test_aclr_model

# With the specified basis and 16-tap extractor and interpolator the model
# misses the target (about 13 dB in L3 and U3, none in L5 and U5).
TESTS_KNOWN_FAIL += test_aclr_model

ACLR_MODEL_DIR := $(BUILD)/aclr_model
ACLR_MODEL_PY := dv/model/closed_loop.py dv/model/aclr.py dv/model/pa_model.py \
  dv/model/orx_model.py dv/model/gen_carrier.py dv/model/fuj_model.py
ACLR_MODEL_CARRIER := dv/tests/cases/carrier_100m.hex

$(ACLR_MODEL_DIR)/inputs.stamp: $(ACLR_MODEL_PY) $(ACLR_MODEL_CARRIER)
	@mkdir -p $(ACLR_MODEL_DIR)
	@touch $@

.PHONY: build-test_aclr_model test_aclr_model
build-test_aclr_model: $(ACLR_MODEL_DIR)/inputs.stamp

test_aclr_model: build-test_aclr_model
	$(PYTHON) dv/model/gen_carrier.py --check $(ACLR_MODEL_CARRIER)
	$(PYTHON) dv/model/closed_loop.py --out $(ACLR_MODEL_DIR)

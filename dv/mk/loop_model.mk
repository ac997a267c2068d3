# LOOP-CONTROL REFERENCE
# Self-test of the loop-control reference and of the stability checker on
# hand-worked cases.
TESTS += test_loop_ref_model
.PHONY: build-test_loop_ref_model test_loop_ref_model
build-test_loop_ref_model:
test_loop_ref_model: build-test_loop_ref_model
	$(PYTHON) dv/model/test_model_loop.py

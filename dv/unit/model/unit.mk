TESTS += test-model rank-check

MODEL_BUILD := $(BUILD)/model

test-model:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/self_test.py

rank-check:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/rank_check.py

# figures only, not part of the test suite
hdec-sweep:
	$(PYTHON) dv/model/hdec_sweep.py --code default
	$(PYTHON) dv/model/hdec_sweep.py --code z256

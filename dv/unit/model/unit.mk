TESTS += test-model rank-check
TESTS += test-model-sdec

MODEL_BUILD := $(BUILD)/model

test-model:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/self_test.py $(if $(UNIT_SEED),--seed $(UNIT_SEED))

rank-check:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/rank_check.py $(if $(UNIT_SEED),--seed $(UNIT_SEED))

test-model-sdec:
	$(PYTHON) dv/model/test_sdec.py $(if $(UNIT_SEED),--seed $(UNIT_SEED))

# figures only, not part of the test suite
hdec-sweep:
	$(PYTHON) dv/model/hdec_sweep.py --code default
	$(PYTHON) dv/model/hdec_sweep.py --code z256

sdec-sweep:
	$(PYTHON) dv/model/sdec_sweep.py

# the 7- and 15-sense paths alone, at the 7-sense points either side of its crossing
sdec-sweep-widest:
	$(PYTHON) dv/model/sdec_sweep.py --paths widest --grid7 3.8,3.9

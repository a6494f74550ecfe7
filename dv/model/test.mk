# Reference model self-check

PYTHON ?= python3

.PHONY: test-model

test-model:
	$(PYTHON) dv/model/test_model.py --work $(BUILD)/model

TEST_TARGETS += test-model

# Rate control on the acceptance scenes, the pcrd cases and eight layers, model only
SEEDS ?= 11

.PHONY: rate-study

rate-study:
	$(PYTHON) dv/model/rate_study.py --seeds $(SEEDS) --work $(BUILD)/model

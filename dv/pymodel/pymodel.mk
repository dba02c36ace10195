PYTHON ?= python3
PYMODEL_BUILD := build/pymodel

.PHONY: test_pymodel accuracy

# quick self-check, run in CI
test_pymodel:
	mkdir -p $(PYMODEL_BUILD)
	PYMODEL_BUILD=$(PYMODEL_BUILD) OMP_NUM_THREADS=1 timeout 600 $(PYTHON) dv/pymodel/selftest.py >$(PYMODEL_BUILD)/test.log 2>&1; \
	  status=$$?; cat $(PYMODEL_BUILD)/test.log; exit $$status

# accuracy sweeps, outside CI, three to seven minutes on eight cores
accuracy:
	mkdir -p $(PYMODEL_BUILD)/accuracy
	OMP_NUM_THREADS=1 $(PYTHON) dv/pymodel/accuracy.py all --out $(PYMODEL_BUILD)/accuracy

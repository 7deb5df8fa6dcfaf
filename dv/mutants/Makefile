PYTHON ?= python3
HERE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

.PHONY: mutants mutants-all baseline equivalence

mutants:
	$(PYTHON) $(HERE)run.py --ci
	$(PYTHON) $(HERE)equivalence/prove.py --all

equivalence:
	$(PYTHON) $(HERE)equivalence/prove.py --all

mutants-all:
	$(PYTHON) $(HERE)run.py

baseline:
	$(PYTHON) $(HERE)run.py --baseline

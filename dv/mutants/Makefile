PYTHON ?= python3
HERE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

.PHONY: mutants mutants-all baseline

mutants:
	$(PYTHON) $(HERE)run.py --ci

mutants-all:
	$(PYTHON) $(HERE)run.py

baseline:
	$(PYTHON) $(HERE)run.py --baseline

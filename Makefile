RTL_DIR   := rtl
BUILD_DIR := build
PYTHON    ?= python3
PYTEST    ?= $(PYTHON) -m pytest
RTL_FILES := $(shell grep -v '^[+#]' $(RTL_DIR)/syw.f)
CHECK_FILES := $(shell grep -v '^[+#]' $(RTL_DIR)/syw_check.f)
LINT_SIZES := 24 4

export TMPDIR := /tmp

.PHONY: lint lint-verilator lint-slang test test-units test-top elab formal model synth pnr gate mutants clean

lint: lint-verilator lint-slang

lint-verilator:
	@for n in $(LINT_SIZES); do \
	  echo "verilator -Wall, N_LINKS=$$n"; \
	  verilator --lint-only -Wall -I$(RTL_DIR)/include $(RTL_DIR)/syw_lint.vlt \
	    $(RTL_FILES) --top-module syw_top -GN_LINKS=$$n || exit 1; \
	done
	@echo "verilator --assert on checkers, N_LINKS=4"
	@verilator --lint-only -Wall -Wno-fatal --assert -I$(RTL_DIR)/include $(RTL_DIR)/syw_lint.vlt \
	  $(RTL_FILES) $(CHECK_FILES) --top-module syw_top -GN_LINKS=4 2>&1 | \
	  tee $(BUILD_DIR)/lint_checkers.log | grep -E '^%Error' && exit 1 || true

lint-slang:
	@mkdir -p $(BUILD_DIR)
	@for n in $(LINT_SIZES); do \
	  echo "slang, N_LINKS=$$n"; \
	  slang --top syw_top -G N_LINKS=$$n -I $(RTL_DIR)/include $(RTL_FILES) \
	    --error-limit 50 -Wextra || exit 1; \
	done

test: test-units test-top

test-units:
	$(PYTEST) -q -n 8 --dist loadgroup dv/units dv/model/tests

test-top:
	$(PYTEST) -q -n 8 --dist loadgroup dv/top

elab:
	@mkdir -p $(BUILD_DIR)
	yosys -q -l $(BUILD_DIR)/elab.log syn/elab.ys

formal:
	$(MAKE) -C formal

model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn

pnr:
	$(MAKE) -C syn/pnr pnr

gate:
	$(MAKE) -k -C dv/gate gate

mutants:
	$(PYTHON) dv/mutants/run.py --ci

clean:
	rm -rf $(BUILD_DIR)

RTL_DIR   := rtl
BUILD_DIR := build
PYTHON    ?= python3
PYTEST    ?= $(PYTHON) -m pytest
RTL_FILES := $(shell grep -v '^[+#]' $(RTL_DIR)/syw.f)
CHECK_FILES := $(shell grep -v '^[+#]' $(RTL_DIR)/syw_check.f)
LINT_SIZES := 24 4
COVERAGE_JOBS ?= 6
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_BUILD_TIMEOUT ?= 40m
TEST_BUILD_JOBS ?= 6
MUTANT_JOBS ?= 8
SEEDS ?= 20
SOAK_JOBS ?= 2

export TMPDIR := /tmp

# Stages given together, as CI gives them, run as one parallel make. Lint,
# elab and the proofs run beside the tests, mutants waits for the tests and
# coverage for mutants. A stage given alone runs as before.
STAGES := $(filter lint test elab formal mutants coverage,$(MAKECMDGOALS))
ifneq ($(word 2,$(STAGES)),)
MAKEFLAGS += -j5 --output-sync=target
endif
ifneq ($(filter test,$(STAGES)),)
mutants coverage: | test
endif
ifneq ($(filter mutants,$(STAGES)),)
coverage: | mutants
endif

.PHONY: lint lint-verilator lint-slang test test-units test-top random-soak coverage elab formal model synth pnr gate mutants clean

lint: lint-verilator lint-slang

lint-verilator:
	@for n in $(LINT_SIZES); do \
	  echo "verilator -Wall, N_LINKS=$$n"; \
	  verilator --lint-only -Wall -I$(RTL_DIR)/include $(RTL_DIR)/syw_lint.vlt \
	    $(RTL_FILES) --top-module syw_top -GN_LINKS=$$n || exit 1; \
	done
	@for n in $(LINT_SIZES); do \
	  echo "verilator -Wall --assert with checkers, N_LINKS=$$n"; \
	  verilator --lint-only -Wall --assert -I$(RTL_DIR)/include $(RTL_DIR)/syw_lint.vlt \
	    $(RTL_FILES) $(CHECK_FILES) --top-module syw_top -GN_LINKS=$$n || exit 1; \
	done

lint-slang:
	@mkdir -p $(BUILD_DIR)
	@for n in $(LINT_SIZES); do \
	  echo "slang, N_LINKS=$$n"; \
	  slang --top syw_top -G N_LINKS=$$n -I $(RTL_DIR)/include $(RTL_FILES) \
	    --error-limit 50 -Wextra || exit 1; \
	done

# The full-size model is built in the background from the start, and its
# entries wait for that build. The tests run at a lower priority, because
# that build is the longest path of the stage.
test:
	mkdir -p $(BUILD_DIR)
	rm -f $(BUILD_DIR)/top24_build.status
	{ $(PYTHON) dv/sywrun.py --build-top 24 --jobs $(TEST_BUILD_JOBS); \
	  echo $$? > $(BUILD_DIR)/top24_build.code; \
	  mv $(BUILD_DIR)/top24_build.code $(BUILD_DIR)/top24_build.status; } > $(BUILD_DIR)/top24_build.log 2>&1 & \
	SYW_BACKGROUND_BUILD=top24:$(abspath $(BUILD_DIR))/top24_build.status \
	  nice -n 10 $(PYTEST) -q -n 8 --dist loadgroup dv/units dv/model/tests dv/top; \
	tests=$$?; \
	wait; \
	if [ "$$(cat $(BUILD_DIR)/top24_build.status)" != 0 ]; then \
	  echo "full-size model failed to build, see $(BUILD_DIR)/top24_build.log"; \
	  tests=1; \
	fi; \
	exit $$tests

test-units:
	$(PYTEST) -q -n 8 --dist loadgroup dv/units dv/model/tests

test-top:
	$(PYTEST) -q -n 8 --dist loadgroup dv/top

random-soak:
	SYW_SOAK_SEEDS=$(SEEDS) $(PYTEST) -q -n $(SOAK_JOBS) dv/top/soak_full.py

# the full-size model is built in the background while the other tests run
# a failing test still leaves its coverage, so the report runs either way
coverage:
	rm -rf $(BUILD_DIR)/cov/*/coverage $(BUILD_DIR)/cov/merged.dat
	mkdir -p $(BUILD_DIR)/cov
	SYW_COVERAGE=1 timeout $(COVERAGE_BUILD_TIMEOUT) $(PYTHON) dv/sywrun.py --build-top 24 \
	  --jobs $(COVERAGE_BUILD_JOBS) > $(BUILD_DIR)/cov/top24_build.log 2>&1 & build=$$!; \
	SYW_COVERAGE=1 $(PYTEST) -q -n $(COVERAGE_JOBS) --dist loadgroup -m "not full_size" \
	  dv/units dv/model/tests dv/top; \
	tests=$$?; \
	if wait $$build; then \
	  SYW_COVERAGE=1 $(PYTEST) -q -n $(COVERAGE_JOBS) -m full_size dv/top || tests=1; \
	else \
	  echo "full-size coverage model failed to build within $(COVERAGE_BUILD_TIMEOUT), see $(BUILD_DIR)/cov/top24_build.log"; \
	  tests=1; \
	fi; \
	$(PYTHON) dv/coverage/report.py --build $(BUILD_DIR)/cov || exit 1; \
	exit $$tests

elab:
	@mkdir -p $(BUILD_DIR)
	yosys -q -l $(BUILD_DIR)/elab.log syn/elab.ys

# the proofs are independent, and the 8-cell one takes by far the longest
formal:
	$(MAKE) -C formal -j 3

model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn

pnr:
	$(MAKE) -C syn/pnr pnr

gate:
	$(MAKE) -k -C dv/gate gate

mutants:
	$(PYTHON) dv/mutants/run.py --ci --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD_DIR)

BUILD := ../../build
SBY := sby -f

PROOFS := xbar guard port-in cells \
	progress-posted progress-distribution progress-all

# proofs that fail on the current RTL, each a known issue in the
# verification plan; they stay out of CI until the RTL is fixed
KNOWN_FAILING :=

CI_PROOFS := $(filter-out $(KNOWN_FAILING),$(PROOFS))

.PHONY: all known-failing $(PROOFS)

all: $(CI_PROOFS)

known-failing: $(KNOWN_FAILING)

xbar:
	cd xbar && $(SBY) xbar.sby -d $(BUILD)/formal_xbar

guard:
	cd guard && $(SBY) guard.sby -d $(BUILD)/formal_guard

port-in:
	cd port_in && $(SBY) port_in.sby -d $(BUILD)/formal_port_in

cells:
	cd cells && $(SBY) cells.sby -d $(BUILD)/formal_cells

progress-posted progress-distribution progress-all:
	cd progress && $(SBY) progress.sby $(subst progress-,,$@) -d $(BUILD)/formal_$(subst -,_,$@)

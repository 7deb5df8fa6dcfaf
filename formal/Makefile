BUILD := ../../build
SBY := sby -f

PROOFS := xbar guard port-in cells cells-lanes \
	progress-posted progress-distribution progress-all \
	tun-rx-parse-n4 tun-rx-parse-n24 \
	ecc-w3 ecc-w5 ecc-w9 ecc-w25 ecc-w29 tun-sync

# proofs that fail on the current RTL, each a known issue in the
# verification plan; they stay out of CI until the RTL is fixed
KNOWN_FAILING :=

CI_PROOFS := $(filter-out $(KNOWN_FAILING),$(PROOFS))

.PHONY: all known-failing tun-rx-retime $(PROOFS)

all: $(CI_PROOFS)

known-failing: $(KNOWN_FAILING)

xbar:
	cd xbar && $(SBY) xbar.sby -d $(BUILD)/formal_xbar

guard:
	cd guard && $(SBY) guard.sby -d $(BUILD)/formal_guard

port-in:
	cd port_in && $(SBY) port_in.sby -d $(BUILD)/formal_port_in

cells:
	cd cells && $(SBY) cells.sby cells4 -d $(BUILD)/formal_cells

cells-lanes:
	cd cells && $(SBY) cells.sby cells8 -d $(BUILD)/formal_cells8

progress-posted progress-distribution progress-all:
	cd progress && $(SBY) progress.sby $(subst progress-,,$@) -d $(BUILD)/formal_$(subst -,_,$@)

tun-rx-parse-n4 tun-rx-parse-n24:
	cd tun_rx_parse && $(SBY) tun_rx_parse.sby $(subst tun-rx-parse-,,$@) -d $(BUILD)/formal_$(subst -,_,$@)

ecc-w3 ecc-w5 ecc-w9 ecc-w25 ecc-w29:
	cd ecc && $(SBY) ecc.sby $(subst ecc-,,$@) -d $(BUILD)/formal_$(subst -,_,$@)

tun-sync:
	cd tun_sync && $(SBY) tun_sync.sby -d $(BUILD)/formal_tun_sync

# The tunnel receiver's parser against the RTL before its queue head registers.
# The target needs the repository history, so it is not part of all.
RETIME_GOLD := 10b042d75e4f823fa878a491c87615b4b3a351cb
RETIME_DIR := $(abspath ../build/formal_tun_rx_retime)

tun-rx-retime:
	rm -rf $(RETIME_DIR)
	mkdir -p $(RETIME_DIR)/gold
	git -C .. archive $(RETIME_GOLD) rtl | tar -x -C $(RETIME_DIR)/gold
	ln -s $(abspath ../rtl) $(RETIME_DIR)/rtl
	cd $(RETIME_DIR) && yosys -q -l parse.log $(abspath tun_rx_retime/parse.ys)

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

ROOT := $(abspath ../..)
N_LINKS := 4
NETLIST ?= $(ROOT)/build/syn/results/asap7/syw_top_n$(N_LINKS)/base/1_2_yosys.v
BUILD := $(ROOT)/build/gate
CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACROS := $(ROOT)/dv/units/port_route/asap7_macro_models.v
PYTHON ?= python3

export TMPDIR := /tmp

.PHONY: gate netlist reset top

gate: reset top

netlist:
	@test -f $(NETLIST) || { echo "$(NETLIST) is missing, run make -C syn synth N_LINKS=$(N_LINKS)"; exit 1; }
	@for source in $$(grep -v '^[+#]' $(ROOT)/rtl/syw.f); do \
	  if [ $(ROOT)/$$source -nt $(NETLIST) ]; then \
	    echo "$$source is newer than the netlist, run make -C syn synth N_LINKS=$(N_LINKS)"; exit 1; fi; \
	done
	@test -n "$(FLOW_HOME)" -a "$(words $(CELLS))" = 6 || { echo "ASAP7 cell models not found"; exit 1; }

# without -gspecify Icarus skips the timing checks of the cell models, whose
# delays are zero anyway
reset: netlist
	mkdir -p $(BUILD)
	rm -f $(BUILD)/reset.vvp $(BUILD)/reset.log
	iverilog -g2005 -o $(BUILD)/reset.vvp -s syw_gate_reset_tb -I $(ROOT)/rtl/include \
	  syw_gate_reset_tb.v $(NETLIST) $(CELLS) $(MACROS) 2> $(BUILD)/reset_compile.log || \
	  { cat $(BUILD)/reset_compile.log; exit 1; }
	vvp -n $(BUILD)/reset.vvp | tee $(BUILD)/reset.log
	grep -q '^PASS' $(BUILD)/reset.log

top: netlist
	SYW_NETLIST=$(NETLIST) $(PYTHON) -m pytest -q -s test_gate.py

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

ROOT := $(abspath ../..)
N_LINKS := 4
NETLIST ?= $(ROOT)/build/syn/results/asap7/syw_top_n$(N_LINKS)/base/1_2_yosys.v
BUILD := $(ROOT)/build/gate
CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACROS := $(ROOT)/dv/units/port_route/asap7_macro_models.v
RTL = $(addprefix $(ROOT)/,$(shell grep -v '^[+#]' $(ROOT)/rtl/syw.f))
SOURCES = $(RTL) $(wildcard $(ROOT)/rtl/include/*.vh) $(ROOT)/syn/config.mk \
  $(ROOT)/syn/platform.mk
PYTHON ?= python3
SYW_GATE_SEED ?= 1
RESET_SEEDS = $(SYW_GATE_SEED) $(shell echo $$(( $(SYW_GATE_SEED) + 1 )))

export TMPDIR := /tmp
export SYW_GATE_SEED

.PHONY: gate harness netlist reset top

gate: harness reset top

harness:
	$(PYTHON) -m pytest -q -p no:cacheprovider test_harness.py

netlist:
	@for tool in iverilog vvp $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "$$tool not found"; exit 1; }; \
	done
	@test -f $(NETLIST) || { echo "$(NETLIST) is missing, run make -C syn synth N_LINKS=$(N_LINKS)"; exit 1; }
	@for source in $(SOURCES); do \
	  test -f $$source || { echo "$$source is missing"; exit 1; }; \
	  if [ $$source -nt $(NETLIST) ]; then \
	    echo "$$source is newer than the netlist, run make -C syn synth N_LINKS=$(N_LINKS)"; exit 1; fi; \
	done
	@test -n "$(FLOW_HOME)" -a "$(words $(CELLS))" = 6 || { echo "ASAP7 cell models not found"; exit 1; }
	@for model in $(CELLS) $(MACROS); do \
	  test -f $$model || { echo "$$model is missing"; exit 1; }; \
	done

# without -gspecify Icarus skips the timing checks of the cell models, whose
# delays are zero anyway
reset: netlist
	mkdir -p $(BUILD)
	rm -rf $(BUILD)/reset*.vvp $(BUILD)/reset*.log $(BUILD)/reset_rtl.vcd $(BUILD)/start_*
	rm -f $(BUILD)/syw_gate_watch.vh $(BUILD)/syw_gate_flops.vh $(BUILD)/syw_gate_start.vh
	$(PYTHON) netlist_ports.py $(NETLIST) --links $(N_LINKS) --bench syw_gate_reset_tb.v \
	  --watch $(BUILD)/syw_gate_watch.vh

	@# the same bench on the RTL gives the register values after reset
	iverilog -g2005 -o $(BUILD)/reset_rtl.vvp -s syw_gate_reset_tb -P syw_gate_reset_tb.N_LINKS=$(N_LINKS) \
	  -D 'SYW_GATE_RTL="$(BUILD)/reset_rtl.vcd"' -I $(ROOT)/rtl/include -I $(BUILD) \
	  syw_gate_reset_tb.v $(RTL) 2> $(BUILD)/reset_rtl_compile.log || \
	  { cat $(BUILD)/reset_rtl_compile.log; exit 1; }
	vvp -n $(BUILD)/reset_rtl.vvp | tee $(BUILD)/reset_rtl.log
	grep -q '^PASS' $(BUILD)/reset_rtl.log
	$(PYTHON) reset_flops.py checks $(NETLIST) --vcd $(BUILD)/reset_rtl.vcd --checks $(BUILD)/syw_gate_flops.vh \
	  $(foreach seed,$(RESET_SEEDS),--start $(seed) $(BUILD)/start_$(seed)/syw_gate_start.vh)

	@# one build from the unknown state and one for each random start
	iverilog -g2005 -o $(BUILD)/reset_unknown.vvp -s syw_gate_reset_tb -P syw_gate_reset_tb.N_LINKS=$(N_LINKS) \
	  -I $(ROOT)/rtl/include -I $(BUILD) \
	  syw_gate_reset_tb.v $(NETLIST) $(CELLS) $(MACROS) 2> $(BUILD)/reset_unknown_compile.log || \
	  { cat $(BUILD)/reset_unknown_compile.log; exit 1; }
	for seed in $(RESET_SEEDS); do \
	  iverilog -g2005 -o $(BUILD)/reset_seed$$seed.vvp -s syw_gate_reset_tb -s syw_gate_start \
	    -P syw_gate_reset_tb.N_LINKS=$(N_LINKS) -D SYW_GATE_START -D SYW_GATE_TOP=syw_gate_reset_tb.u_top \
	    -I $(ROOT)/rtl/include -I $(BUILD)/start_$$seed -I $(BUILD) \
	    syw_gate_reset_tb.v syw_gate_start.v $(NETLIST) $(CELLS) $(MACROS) 2> $(BUILD)/reset_seed$${seed}_compile.log || \
	    { cat $(BUILD)/reset_seed$${seed}_compile.log; exit 1; }; \
	done
	@# a port of the wrong width is only a warning in Icarus
	@if grep 'warning: Port .* expects' $(BUILD)/reset_*compile.log; then exit 1; fi

	@# every run goes ahead when an earlier one fails
	status=0; \
	for run in unknown $(addprefix seed,$(RESET_SEEDS)); do \
	  echo "reset bench, start $$run"; \
	  vvp -n $(BUILD)/reset_$$run.vvp | tee $(BUILD)/reset_$$run.log || status=1; \
	  grep -q '^PASS' $(BUILD)/reset_$$run.log || status=1; \
	done; \
	$(PYTHON) reset_flops.py summary $(BUILD)/reset_unknown.log \
	  $(foreach seed,$(RESET_SEEDS),$(BUILD)/reset_seed$(seed).log) || status=1; \
	exit $$status

top: netlist
	SYW_NETLIST=$(NETLIST) SYW_N_LINKS=$(N_LINKS) $(PYTHON) -m pytest -q -s -p no:cacheprovider test_gate.py

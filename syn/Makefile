SHELL := bash
.SHELLFLAGS := -eo pipefail -c

SYN_DIR := $(abspath .)
ROOT := $(abspath ..)
N_LINKS ?= 24
WORK_HOME := $(ROOT)/build/syn
NICKNAME := syw_top_n$(N_LINKS)
RESULTS := $(WORK_HOME)/results/asap7/$(NICKNAME)/base
REPORTS := $(WORK_HOME)/reports/asap7/$(NICKNAME)/base
ORFS = $(MAKE) --no-print-directory -C $(WORK_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK_HOME) N_LINKS=$(N_LINKS)

export TMPDIR := /tmp

.PHONY: synth clean

synth:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v sta > /dev/null || { echo "sta not found"; exit 1; }
	mkdir -p $(WORK_HOME)
	@# the flow does not track its configuration, so a change starts over
	if [ $(SYN_DIR)/config.mk -nt $(RESULTS)/1_2_yosys.v -o \
	     $(SYN_DIR)/platform.mk -nt $(RESULTS)/1_2_yosys.v ]; then $(ORFS) clean_synth; fi
	$(ORFS) synth
	LIB_FILES="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  NETLIST=$(RESULTS)/1_2_yosys.v SDC_FILE=$(SYN_DIR)/constraint.sdc \
	  UNIT_REPORT=$(REPORTS)/sta_units.txt \
	  sta -no_init -no_splash -exit $(SYN_DIR)/sta.tcl > $(REPORTS)/sta.log 2>&1 || \
	  { tail -20 $(REPORTS)/sta.log; exit 1; }
	python3 $(SYN_DIR)/summary.py $(REPORTS)/synth_stat.txt $(REPORTS)/sta_units.txt \
	  $(REPORTS)/sta.log | tee $(REPORTS)/summary.txt

clean:
	rm -rf $(WORK_HOME)

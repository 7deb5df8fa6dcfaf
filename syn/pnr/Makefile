SHELL := bash
.SHELLFLAGS := -eo pipefail -c

PNR_DIR := $(abspath .)
ROOT := $(abspath ../..)
UNIT ?= syw_route
N_LINKS ?= 24
NUM_CORES ?= 4
WORK_HOME := $(ROOT)/build/pnr
VARIANT ?=
NICKNAME := $(UNIT)$(if $(VARIANT),_$(VARIANT))_n$(N_LINKS)
RESULTS := $(WORK_HOME)/results/asap7/$(NICKNAME)/base
REPORTS := $(WORK_HOME)/reports/asap7/$(NICKNAME)/base
ORFS = $(MAKE) --no-print-directory -C $(WORK_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_DIR)/config.mk WORK_HOME=$(WORK_HOME) UNIT=$(UNIT) \
  N_LINKS=$(N_LINKS) VARIANT=$(VARIANT) NUM_CORES=$(NUM_CORES)

export TMPDIR := /tmp

.PHONY: pnr latency classes start table clean

pnr: start
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(PNR_DIR)/unit_report.tcl RUN_LOG_NAME_STEM=7_unit_report
	python3 $(PNR_DIR)/table.py $(REPORTS) | tee $(REPORTS)/table.txt

# worst WC setup slack of the routed unit by path class (input or register
# to output or register), for a unit that misses setup
classes:
	$(ORFS) run RUN_SCRIPT=$(PNR_DIR)/path_classes.tcl RUN_LOG_NAME_STEM=7_path_classes
	cat $(REPORTS)/7_path_classes.txt

# to clock tree synthesis, then the flop at the median insertion delay
# becomes the unit's port clock reference in clock_reference.txt
latency: export CLOCK_REFERENCE_REQUIRED = 0
latency: start
	$(ORFS) cts
	$(ORFS) run RUN_SCRIPT=$(PNR_DIR)/latency.tcl RUN_LOG_NAME_STEM=4_latency
	cat $(REPORTS)/4_latency.txt
	flock $(PNR_DIR)/clock_reference.txt python3 $(PNR_DIR)/record_reference.py \
	  $(PNR_DIR)/clock_reference.txt $(NICKNAME) \
	  $(REPORTS)/4_latency.txt

start:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v openroad > /dev/null || { echo "openroad not found"; exit 1; }
	mkdir -p $(WORK_HOME) $(RESULTS)
	@# the flow tracks neither its configuration nor the floorplan settings
	if [ $(PNR_DIR)/config.mk -nt $(RESULTS)/1_synth.odb -o \
	     $(ROOT)/syn/platform.mk -nt $(RESULTS)/1_synth.odb -o \
	     $(PNR_DIR)/constraint.sdc -nt $(RESULTS)/1_synth.odb -o \
	     $(PNR_DIR)/insertion.tcl -nt $(RESULTS)/1_synth.odb ]; then \
	  $(ORFS) clean_all; fi
	$(ORFS) print-CORE_UTILIZATION print-PLACE_DENSITY print-CORE_ASPECT_RATIO \
	  print-MACRO_PLACE_HALO print-HOLD_SLACK_MARGIN print-PLACE_PINS_ARGS > $(RESULTS)/floorplan.new
	@grep '^$(NICKNAME) ' $(PNR_DIR)/clock_reference.txt >> $(RESULTS)/floorplan.new || \
	  [ "$(CLOCK_REFERENCE_REQUIRED)" = 0 ] || \
	  { echo "no clock reference for $(NICKNAME) in clock_reference.txt, run make latency"; exit 1; }
	@# The SDC is evaluated when the netlist is read into the first database,
	@# so a new reference redoes that step as well as the floorplan.
	if ! cmp -s $(RESULTS)/floorplan.new $(RESULTS)/floorplan.txt; then \
	  rm -f $(RESULTS)/1_synth.odb $(RESULTS)/1_synth.sdc; \
	  $(ORFS) clean_floorplan; mv $(RESULTS)/floorplan.new $(RESULTS)/floorplan.txt; fi

# every unit started so far, or the ones named (UNITS="syw_route_n24 ...")
UNITS ?= $(notdir $(patsubst %/base,%,$(wildcard $(WORK_HOME)/reports/asap7/*/base)))

table:
	python3 $(PNR_DIR)/table.py $(foreach unit,$(sort $(UNITS)),$(WORK_HOME)/reports/asap7/$(unit)/base)

clean:
	rm -rf $(WORK_HOME)

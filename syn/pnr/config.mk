SYW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
UNIT ?= syw_route
N_LINKS ?= 24

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
# a variant names one parameter set of a unit with several instances
VARIANT ?=
export DESIGN_NICKNAME = $(UNIT)$(if $(VARIANT),_$(VARIANT))_n$(N_LINKS)

# sources
export VERILOG_FILES = $(addprefix $(SYW_ROOT)/,$(shell grep -v '^[+#]' $(SYW_ROOT)/rtl/syw.f))
export VERILOG_INCLUDE_DIRS = $(SYW_ROOT)/rtl/include
export VERILOG_DEFINES = -D SYW_ASAP7
export SDC_FILE = $(SYW_ROOT)/syn/pnr/constraint.sdc

# unit parameters as syw_top passes them, first link for the per-link units
PARAMS_syw_port_in = PORT 1 HAS_FIFO 1
PARAMS_syw_guard = PORT 1
# tunnel receive lanes as the receiver sets them: a link's queue, queue 25
# and the routed queue 26 (the other sub-units' defaults are those of
# N_LINKS = 24)
PARAMS_syw_tun_rx_lane_link = DEPTH 16 ROUTED 0
PARAMS_syw_tun_rx_lane_local = DEPTH 32 ROUTED 0
PARAMS_syw_tun_rx_lane_routed = DEPTH 32 ROUTED 1
export VERILOG_TOP_PARAMS = N_LINKS $(N_LINKS) $(PARAMS_$(UNIT)) $(PARAMS_$(UNIT)_$(VARIANT))

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 0

# corners and platform memories
include $(SYW_ROOT)/syn/platform.mk

# floorplan, per unit in floorplan.mk
include $(SYW_ROOT)/syn/pnr/floorplan.mk
export CORE_UTILIZATION = $(UTILIZATION)
export PLACE_DENSITY = $(DENSITY)
export CORE_ASPECT_RATIO = $(ASPECT)
export CORE_MARGIN = 2

# Repair aims past zero because the estimates make the long clock and port
# wires slower than the extraction does. A launching flop's clock and data
# then arrive earlier in the final timing, and a path captured by the ideal
# port clock loses the whole difference. The hold margin is set per unit in
# floorplan.mk.
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN)
export SETUP_SLACK_MARGIN = 5

SYW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
UNIT ?= syw_route
N_LINKS ?= 24

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_n$(N_LINKS)

# sources
export VERILOG_FILES = $(addprefix $(SYW_ROOT)/,$(shell grep -v '^[+#]' $(SYW_ROOT)/rtl/syw.f))
export VERILOG_INCLUDE_DIRS = $(SYW_ROOT)/rtl/include
export VERILOG_DEFINES = -D SYW_ASAP7
export SDC_FILE = $(SYW_ROOT)/syn/pnr/constraint.sdc

# unit parameters as syw_top passes them, first link for the per-link units
PARAMS_syw_port_in = PORT 1 HAS_FIFO 1
PARAMS_syw_guard = PORT 1
export VERILOG_TOP_PARAMS = N_LINKS $(N_LINKS) $(PARAMS_$(UNIT))

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 0

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# platform memories
SYW_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SYW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan, per unit in floorplan.mk
include $(SYW_ROOT)/syn/pnr/floorplan.mk
export CORE_UTILIZATION = $(UTILIZATION)
export PLACE_DENSITY = $(DENSITY)
export CORE_ASPECT_RATIO = $(ASPECT)
export CORE_MARGIN = 2

# repair aims a little past zero to cover the gap between the global
# route estimate and the extracted wires
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 5

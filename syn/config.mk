SYW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
N_LINKS ?= 24

export PLATFORM = asap7
export DESIGN_NAME = syw_top
export DESIGN_NICKNAME = syw_top_n$(N_LINKS)

# sources
RTL_ROOT ?= $(SYW_ROOT)
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^[+#]' $(RTL_ROOT)/rtl/syw.f))
export VERILOG_INCLUDE_DIRS = $(RTL_ROOT)/rtl/include
export VERILOG_DEFINES = -D SYW_ASAP7
export VERILOG_TOP_PARAMS = N_LINKS $(N_LINKS)
export SDC_FILE = $(SYW_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Keep every module with logic so that cells and paths can be charged to
# their unit. This costs the little optimization across unit boundaries.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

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

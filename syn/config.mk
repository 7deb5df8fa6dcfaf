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

# corners and platform memories
include $(SYW_ROOT)/syn/platform.mk

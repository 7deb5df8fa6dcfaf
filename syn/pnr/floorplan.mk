UTILIZATION ?= $(or $(UTILIZATION_$(UNIT)),40)
DENSITY ?= $(or $(DENSITY_$(UNIT)),0.60)
ASPECT ?= $(or $(ASPECT_$(UNIT)),1)

# port clock reference (see constraint.sdc): the flop clock pin per unit
# and size, written into clock_reference.txt by make latency; make pnr
# needs one
export SYW_PNR_DIR = $(SYW_ROOT)/syn/pnr
export CLOCK_REFERENCE_FILE = $(SYW_PNR_DIR)/clock_reference.txt
export CLOCK_REFERENCE_REQUIRED ?= 1

# hold repair margin (ps), wider in the units with longer clock trees and
# port wires, where the estimates are further off
HOLD_MARGIN_syw_route = 40
HOLD_MARGIN_syw_slot = 40
HOLD_MARGIN_syw_lnode = 40
HOLD_MARGIN_syw_xbar = 40
HOLD_MARGIN_syw_csr = 40
HOLD_MARGIN_syw_tun_tx = 40
HOLD_MARGIN ?= $(or $(HOLD_MARGIN_$(UNIT)),20)

# wider macro halos where the default leaves power channels between
# macros too narrow for the M2 rails
HALO_syw_tun_rx = 4 4
ifneq ($(HALO_$(UNIT)),)
export MACRO_PLACE_HALO = $(HALO_$(UNIT))
endif

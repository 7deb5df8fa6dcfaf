# The csr has about 4,000 port bits and the crossbar about 2,000. At 40 %
# the csr's pins filled every second M4 and M5 track of all four edges, so
# both get a larger core and pins at least three tracks apart, and the csr
# a lower placement density that spreads its cells towards the pins.
UTILIZATION_syw_csr = 20
DENSITY_syw_csr = 0.40
UTILIZATION_syw_xbar = 30
# The crossbar's first detailed routing pass at density 0.60 left most of
# its violations on M2 and M3 inside the cell rows of the output
# multiplexer trees, so its cells are spread over the 30 % core.
DENSITY_syw_xbar = 0.40
PIN_DISTANCE_syw_csr = 3
PIN_DISTANCE_syw_xbar = 3
ifneq ($(PIN_DISTANCE_$(UNIT)),)
export PLACE_PINS_ARGS = -min_distance $(PIN_DISTANCE_$(UNIT)) -min_distance_in_tracks
endif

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

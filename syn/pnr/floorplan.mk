UTILIZATION ?= $(or $(UTILIZATION_$(UNIT)),40)
DENSITY ?= $(or $(DENSITY_$(UNIT)),0.60)
ASPECT ?= $(or $(ASPECT_$(UNIT)),1)

# clock latency at the ports (ps), per unit and size
LATENCY_syw_guard_n24 = 97
LATENCY_syw_port_in_n24 = 120
LATENCY_syw_tcode_n24 = 127
LATENCY_syw_route_n24 = 184
LATENCY_syw_slot_n24 = 177
LATENCY_syw_lnode_n24 = 155
LATENCY_syw_xbar_n24 = 302
LATENCY_syw_csr_n24 = 335
LATENCY_syw_tun_tx_n4 = 312
LATENCY ?= $(LATENCY_$(UNIT)_n$(N_LINKS))
export CLOCK_LATENCY = $(LATENCY)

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

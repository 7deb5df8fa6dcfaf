UTILIZATION ?= $(or $(UTILIZATION_$(UNIT)),40)
DENSITY ?= $(or $(DENSITY_$(UNIT)),0.60)
ASPECT ?= $(or $(ASPECT_$(UNIT)),1)

# hold buffers past the resizer's default limit
HOLD_BUFFER_PERCENT_syw_tcode = 100
HOLD_BUFFER_PERCENT_syw_xbar = 100
HOLD_BUFFER_PERCENT ?= $(HOLD_BUFFER_PERCENT_$(UNIT))
ifneq ($(HOLD_BUFFER_PERCENT),)
export HOLD_BUFFER_PERCENT
export PRE_CTS_TCL = $(SYW_ROOT)/syn/pnr/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYW_ROOT)/syn/pnr/hold_buffers.tcl
endif

# wider macro halos where the default leaves power channels between
# macros too narrow for the M2 rails
HALO_syw_tun_rx = 4 4
ifneq ($(HALO_$(UNIT)),)
export MACRO_PLACE_HALO = $(HALO_$(UNIT))
endif

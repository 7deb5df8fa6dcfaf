`verilator_config

// the local node port has no guard, so its guard hooks stay open
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_lead_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_char'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_cut'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_end'*"

// slot_start is published for the checkers and the testbench
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'slot_start'*"

// the local node instance of syw_port_in ties off its link and guard inputs
lint_off -rule UNUSEDSIGNAL -file "*/syw_port_in.v" -match "*'link_running'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_port_in.v" -match "*'link_error'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_port_in.v" -match "*'lead_verdict'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_port_in.v" -match "*'fifo_count'*"

// PORT and N_LINKS keep one parameter set on every port unit
lint_off -rule UNUSEDPARAM -file "*/syw_port_in.v" -match "*'PORT'*"
lint_off -rule UNUSEDPARAM -file "*/syw_guard.v" -match "*'PORT'*"
lint_off -rule UNUSEDPARAM -file "*/syw_guard.v" -match "*'N_LINKS'*"
lint_off -rule UNUSEDPARAM -file "*/syw_lnode.v" -match "*'N_LINKS'*"

// pstrb and pprot are ignored by the register map
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr.v" -match "*'s_apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr.v" -match "*'s_apb_pprot'*"

// FLOP_LIMIT selects macros only when SYW_ASAP7 is defined
lint_off -rule UNUSEDPARAM -file "*/syw_ram_1rw.v" -match "*'FLOP_LIMIT'*"
lint_off -rule UNUSEDPARAM -file "*/syw_ram_1r1w.v" -match "*'FLOP_LIMIT'*"

// K is even, so its lowest bit is not used after rounding
lint_off -rule UNUSEDSIGNAL -file "*/syw_slot_timer.v" -match "*'k_limited'*"

// counter increments of ports without that counter source are zero
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'port_increment'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'single_events'*"

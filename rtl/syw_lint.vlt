`verilator_config

// the local node port has no guard, so its guard hooks stay open
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_lead_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_char'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_cut'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_end'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_char_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_char_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_char_close'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_res_pop'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'ln_pkt_win'*"

// slot_start is published for the checkers and the testbench
lint_off -rule UNUSEDSIGNAL -file "*/syw_top.v" -match "*'slot_start'*"

// the value of a code that divides is kept whole for the slot checker, which
// asserts that every value the engine takes is in range
lint_off -rule UNUSEDSIGNAL -file "*/syw_slot_timer.v" -match "*'cand_reg'*"

// RAM accesses and dropped write-backs of the routing table are read by the
// route checker only
lint_off -rule UNUSEDSIGNAL -file "*/syw_route.v" -match "*'copy_ram_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_route.v" -match "*'scrub_dropped'*"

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

// events without an interrupt bit are only counted
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_global.v" -match "*'evt_tc'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_global.v" -match "*'evt_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_global.v" -match "*'evt_tx'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_global.v" -match "*'evt_rx'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_global.v" -match "*'evt_sync'*"

// K is even, so its lowest bit is not used after rounding
lint_off -rule UNUSEDSIGNAL -file "*/syw_slot_timer.v" -match "*'k_limited'*"

// counter increments of ports without that counter source are zero
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'increment'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'single_events'*"

// counter numbers need fewer bits at reduced sizes
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'request_wide'*"

// pre-counter carries are read by the csr checker only
lint_off -rule UNUSEDSIGNAL -file "*/syw_csr_count.v" -match "*'pending_wrap'*"

// a lost schedule error event is read by the slot checker only
lint_off -rule UNUSEDSIGNAL -file "*/syw_slot_bank.v" -match "*'lost'*"

// tunnel lanes of stopped outputs wait for their head-of-line timeout, so
// the output running status is not read
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx.v" -match "*'out_running'*"

// only the lane of queue 26 keeps a route and presents a destination mask
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx.v" -match "*'out_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_lane.v" -match "*'head_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_lane.v" -match "*'head_multi'*"

// the queue and head flag of the visit at the rams are read by the checkers only
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_engine.v" -match "*'active_queue'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_engine.v" -match "*'active_head'*"

// reserved record header bits and the keep bits of whole words are not read
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_write.v" -match "*'header'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_rx_parse.v" -match "*'beat_keep_reg'*"

// an end queue entry keeps a spare bit, and the padded payload length is
// only read in whole words
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_tx_lane.v" -match "*'end_head_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_tx_mac.v" -match "*'payload_round'*"

// the frame list and beat FIFO hold every frame the frame buffer can hold,
// so their ready and count outputs are not needed; the tunnel checker
// asserts that neither overflows
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_tx_mac.v" -match "*'desc_can_push'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_tx_mac.v" -match "*'desc_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/syw_tun_tx_mac.v" -match "*'beat_can_push'*"

// port and queue indices keep the five-bit port number width at every size;
// at reduced sizes their upper bits are zero when they select a bit
lint_off -rule WIDTHTRUNC -file "*" -match "*Bit extraction of * requires 3 bit index, not 5 bits*"

// port indices compared with size parameters, which Verilator sizes to 32
// bits at reduced sizes only
lint_off -rule WIDTHEXPAND -file "*/syw_csr.v" -match "*expects 32 bits on the LHS*"
lint_off -rule WIDTHEXPAND -file "*/syw_tun_rx_pick.v" -match "*expects 32 bits on the LHS*"
lint_off -rule WIDTHEXPAND -file "*/syw_tun_rx_parse.v" -match "*expects 32 bits on the LHS*"

// checkers take their unit's parameter set, and the fifo checker reads only
// the count
lint_off -rule UNUSEDPARAM -file "*/checkers/syw_port_in_check.sv" -match "*'N_LINKS'*"
lint_off -rule UNUSEDPARAM -file "*/checkers/syw_csr_check.sv" -match "*'N_LINKS'*"
lint_off -rule UNUSEDPARAM -file "*/checkers/syw_fifo_check.sv" -match "*'WIDTH'*"

// the tick rule covers the link transmitters only, so the local node and
// tunnel enable bits are not read, and the master-ignored event has no rule
lint_off -rule UNUSEDSIGNAL -file "*/checkers/syw_tcode_check.sv" -match "*'cfg_tx_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/checkers/syw_tcode_check.sv" -match "*'evt'*"

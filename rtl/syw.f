+incdir+rtl/include
rtl/syw_fifo.v
rtl/syw_rr_arb.v
rtl/syw_ram_1rw.v
rtl/syw_ram_1r1w.v
rtl/syw_ecc_enc.v
rtl/syw_ecc_dec.v
rtl/syw_port_in.v
rtl/syw_guard.v
rtl/syw_classifier.v
rtl/syw_route.v
rtl/syw_xbar_lane.v
rtl/syw_xbar_out.v
rtl/syw_xbar.v
rtl/syw_tcode.v
rtl/syw_slot_div.v
rtl/syw_slot_bank.v
rtl/syw_slot_timer.v
rtl/syw_slot.v
rtl/syw_lnode_tx.v
rtl/syw_lnode_rx.v
rtl/syw_lnode.v
rtl/syw_tun_tx_lane.v
rtl/syw_tun_tx_plan.v
rtl/syw_tun_tx_pack.v
rtl/syw_tun_tx_mac.v
rtl/syw_tun_tx.v
rtl/syw_tun_sync.v
rtl/syw_tun_rx_pick.v
rtl/syw_tun_rx_cells.v
rtl/syw_tun_rx_parse.v
rtl/syw_tun_rx_write.v
rtl/syw_tun_rx_state.v
rtl/syw_tun_rx_lane.v
rtl/syw_tun_rx_engine.v
rtl/syw_tun_rx.v
rtl/syw_csr_global.v
rtl/syw_csr_port.v
rtl/syw_csr_count.v
rtl/syw_csr_ecc.v
rtl/syw_csr.v
rtl/syw_top.v

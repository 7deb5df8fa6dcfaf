+incdir+include
syw_fifo.v
syw_rr_arb.v
syw_ram_1rw.v
syw_ram_1r1w.v
syw_port_in.v
syw_guard.v
syw_route.v
syw_xbar.v
syw_tcode.v
syw_slot.v
syw_lnode.v
syw_tun_tx.v
syw_tun_rx.v
syw_csr.v
syw_top.v

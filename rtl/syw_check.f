rtl/checkers/syw_fifo_check.sv
rtl/checkers/syw_port_in_check.sv
rtl/checkers/syw_route_check.sv
rtl/checkers/syw_slot_check.sv
rtl/checkers/syw_guard_check.sv
rtl/checkers/syw_classifier_check.sv
rtl/checkers/syw_tun_tx_check.sv
rtl/checkers/syw_tun_tx_lane_check.sv
rtl/checkers/syw_xbar_check.sv
rtl/checkers/syw_csr_check.sv
rtl/checkers/syw_tcode_check.sv
rtl/checkers/syw_lnode_check.sv
rtl/checkers/syw_tun_rx_check.sv
rtl/checkers/syw_top_check.sv
rtl/checkers/syw_tun_rx_lane_check.sv
rtl/checkers/syw_tun_rx_engine_check.sv
rtl/checkers/syw_tun_sync_check.sv

`verilator_config

// tb_tun_rx_parse holds the writer by forcing this net, and Verilator lets
// VPI force only a net declared forceable
forceable -module "syw_tun_rx" -var "running"

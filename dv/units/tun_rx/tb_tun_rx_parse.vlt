`verilator_config

// tb_tun_rx_parse holds the writer by forcing this net
forceable -module "syw_tun_rx" -var "running"

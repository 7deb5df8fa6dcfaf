# syw_tun_rx_parse at four links, the RTL before the queue head registers
# (gold) against the current RTL (gate), both flattened with the FIFO RAM in
# flops. Registers and outputs are matched by name. A head register exists
# only in the gate and is tied to the gold queue entry through the matched
# outputs, so the induction needs no further invariant.

read_verilog -sv -I gold/rtl/include gold/rtl/syw_ram_1r1w.v gold/rtl/syw_tun_rx_parse.v
chparam -set N_LINKS 4 syw_tun_rx_parse
hierarchy -top syw_tun_rx_parse
flatten
prep -top syw_tun_rx_parse
memory_map
opt_clean
rename syw_tun_rx_parse gold
design -stash gold

read_verilog -sv -I rtl/include rtl/syw_ram_1r1w.v rtl/syw_tun_rx_parse.v
chparam -set N_LINKS 4 syw_tun_rx_parse
hierarchy -top syw_tun_rx_parse
flatten
prep -top syw_tun_rx_parse
memory_map
opt_clean
rename syw_tun_rx_parse gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert

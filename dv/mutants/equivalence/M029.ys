# syw_tun_rx at full size, the writer's cell RAM address set to all ones while
# its write enable is low. The RAM takes the read engine's address then. The writer
# is flattened into the top level, and every other submodule is identical in
# both designs and read as a black box.

read_verilog -sv -lib -I gold/include gold/syw_ram_1rw.v gold/syw_ram_1r1w.v gold/syw_tun_rx_pick.v gold/syw_tun_rx_cells.v gold/syw_tun_rx_parse.v gold/syw_tun_rx_state.v gold/syw_tun_rx_lane.v gold/syw_tun_rx_engine.v
read_verilog -sv -I gold/include gold/syw_tun_rx_write.v gold/syw_tun_rx.v
chparam -set N_LINKS 24 syw_tun_rx
hierarchy -top syw_tun_rx
proc
flatten
opt_clean
rename syw_tun_rx gold
design -stash gold

read_verilog -sv -lib -I gate/include gate/syw_ram_1rw.v gate/syw_ram_1r1w.v gate/syw_tun_rx_pick.v gate/syw_tun_rx_cells.v gate/syw_tun_rx_parse.v gate/syw_tun_rx_state.v gate/syw_tun_rx_lane.v gate/syw_tun_rx_engine.v
read_verilog -sv -I gate/include gate/syw_tun_rx_write.v gate/syw_tun_rx.v
chparam -set N_LINKS 24 syw_tun_rx
hierarchy -top syw_tun_rx
proc
flatten
opt_clean
rename syw_tun_rx gate
design -stash gate

design -load gold
design -copy-from gate -as gate gate

# The changed address is left unmatched, so only the address at the RAM port
# must match. The write enable and the address are set in the same branch
# from the same registers, so no invariant is needed.
write_file blacklist <<EOT
data_waddr
u_write.data_waddr
EOT

equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert

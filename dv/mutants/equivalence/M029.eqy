# syw_tun_rx with four links, the writer's cell RAM address set to all ones
# while its write enable is low. The RAM takes the reader's address then. The
# writer is flattened into the top level, and every other submodule is
# identical in both designs and read as a black box.

[gold]
read_verilog -sv -lib -I gold/include gold/syw_ram_1rw.v gold/syw_ram_1r1w.v gold/syw_tun_rx_pick.v gold/syw_tun_rx_cells.v gold/syw_tun_rx_parse.v gold/syw_tun_rx_state.v gold/syw_tun_rx_reader.v gold/syw_tun_rx_desc_port.v gold/syw_tun_rx_data_port.v
read_verilog -sv -I gold/include gold/syw_tun_rx_write.v gold/syw_tun_rx.v
chparam -set N_LINKS 4 syw_tun_rx
hierarchy -top syw_tun_rx
flatten
prep -top syw_tun_rx

[gate]
read_verilog -sv -lib -I gate/include gate/syw_ram_1rw.v gate/syw_ram_1r1w.v gate/syw_tun_rx_pick.v gate/syw_tun_rx_cells.v gate/syw_tun_rx_parse.v gate/syw_tun_rx_state.v gate/syw_tun_rx_reader.v gate/syw_tun_rx_desc_port.v gate/syw_tun_rx_data_port.v
read_verilog -sv -I gate/include gate/syw_tun_rx_write.v gate/syw_tun_rx.v
chparam -set N_LINKS 4 syw_tun_rx
hierarchy -top syw_tun_rx
flatten
prep -top syw_tun_rx

# the changed address itself differs, only the RAM address it drives must match
[match *]
gold-nomatch data_waddr
gold-nomatch u_write.data_waddr

# the write enable is cut at the RAM, so the address mux gets its logic back
[partition *]
amend u_write.data_we
amend data_we

[strategy sat]
use sat
depth 2

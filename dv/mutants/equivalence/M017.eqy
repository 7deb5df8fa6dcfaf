# syw_xbar with four links, the tunnel queue input's lane bit forced high. The
# submodules are identical in both designs and are read as black boxes.

[gold]
read_verilog -sv -lib -I gold/include gold/syw_fifo.v gold/syw_rr_arb.v gold/syw_xbar_lane.v gold/syw_xbar_out.v
read_verilog -sv -I gold/include gold/syw_xbar.v
chparam -set N_LINKS 4 syw_xbar
prep -top syw_xbar

[gate]
read_verilog -sv -lib -I gate/include gate/syw_fifo.v gate/syw_rr_arb.v gate/syw_xbar_lane.v gate/syw_xbar_out.v
read_verilog -sv -I gate/include gate/syw_xbar.v
chparam -set N_LINKS 4 syw_xbar
prep -top syw_xbar

# the changed wire itself differs, only what it drives must match
[match *]
gold-nomatch lane_owned

[strategy sat]
use sat
depth 5

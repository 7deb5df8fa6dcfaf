[tasks]
place
count

[options]
mode prove
depth 2

[engines]
place: smtbmc yices
count: abc pdr

[script]
read_slang -I . syw_defs.vh syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal
count: chparam -set COUNTS 1 syw_tun_rx_cells_formal
prep -top syw_tun_rx_cells_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_tun_rx_cells.v
syw_tun_rx_cells_formal.sv

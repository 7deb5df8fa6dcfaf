# unbounded proof by k-induction at 4 cells and two queues, depth is the
# induction length
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal
prep -top syw_tun_rx_cells_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/include/syw_ram_tiling.vh
../../rtl/syw_ram_1r1w.v
../../rtl/syw_tun_rx_cells.v
syw_tun_rx_cells_formal.sv

# unbounded proof by abc pdr at 8 cells and two queues
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal
prep -top syw_tun_rx_cells_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_ram_1r1w.v
../../rtl/syw_tun_rx_cells.v
syw_tun_rx_cells_formal.sv

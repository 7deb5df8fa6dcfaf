# unbounded proofs by k-induction, depth is the induction length
# cells4: four cells in two list words of two lanes, and two queues
# cells8: eight cells in two list words of four lanes, as in the receiver
[tasks]
cells4: default
cells8

[options]
mode prove
depth 2

[engines]
cells4: smtbmc yices
cells8: smtbmc bitwuzla

[script]
cells4: read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal
cells8: read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal -G CELLS=8 -G CELL_W=3 -G LANES=4 -G LANE_W=2
prep -top syw_tun_rx_cells_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/include/syw_ram_tiling.vh
../../rtl/syw_ram_1r1w.v
../../rtl/syw_tun_rx_cells.v
syw_tun_rx_cells_formal.sv

# unbounded proofs: place by k-induction (depth is the induction length),
# count by abc pdr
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
place: read_slang -I . syw_defs.vh syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal
count: read_slang -I . syw_defs.vh syw_tun_rx_cells.v syw_tun_rx_cells_formal.sv --top syw_tun_rx_cells_formal -G COUNTS=1
prep -top syw_tun_rx_cells_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_tun_rx_cells.v
syw_tun_rx_cells_formal.sv

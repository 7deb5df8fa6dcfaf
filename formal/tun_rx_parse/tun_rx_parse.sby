# unbounded proofs by k-induction from reset at N_LINKS = 4 and 24, depth is
# the induction length (2 cycles)
[tasks]
n4
n24

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
n4: read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_parse.v syw_tun_rx_parse_formal.sv --top syw_tun_rx_parse_formal -G N_LINKS=4
n24: read_slang -I . syw_defs.vh syw_ram_1r1w.v syw_tun_rx_parse.v syw_tun_rx_parse_formal.sv --top syw_tun_rx_parse_formal -G N_LINKS=24
prep -top syw_tun_rx_parse_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/include/syw_ram_tiling.vh
../../rtl/syw_ram_1r1w.v
../../rtl/syw_tun_rx_parse.v
syw_tun_rx_parse_formal.sv

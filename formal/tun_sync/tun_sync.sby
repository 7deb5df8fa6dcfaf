# unbounded proof by k-induction at TIME_W = 8, depth is the induction length
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . syw_defs.vh syw_tun_sync.v syw_tun_sync_formal.sv --top syw_tun_sync_formal
prep -top syw_tun_sync_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_tun_sync.v
syw_tun_sync_formal.sv

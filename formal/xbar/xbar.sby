# unbounded proof by k-induction at N_LINKS = 2, depth is the induction length
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_formal.sv --top syw_xbar_formal
prep -top syw_xbar_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_rr_arb.v
../../rtl/syw_xbar_lane.v
../../rtl/syw_xbar_out.v
../../rtl/syw_xbar.v
syw_xbar_formal.sv

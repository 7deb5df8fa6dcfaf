[tasks]
prove
find

[options]
prove: mode prove
find: mode bmc
find: depth 40

[engines]
prove: abc pdr
find: smtbmc yices

[script]
read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G BOUND=12
prep -top syw_xbar_progress

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_rr_arb.v
../../rtl/syw_xbar_lane.v
../../rtl/syw_xbar_out.v
../../rtl/syw_xbar.v
syw_xbar_progress.sv

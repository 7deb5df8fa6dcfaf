# unbounded proofs by k-induction at N_LINKS = 2 with packets of at most 3
# characters, depth is the induction length
# posted: no distribution traffic, every request and direct lane granted
#   within 22 cycles
# distribution: all traffic, every distribution request granted within 35
#   cycles
# all: all traffic, unicast, group-adaptive and direct lane requests granted
#   within 77 cycles and distribution requests within 35
[tasks]
posted
distribution
all

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
posted: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=1
distribution: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=2
all: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=0
prep -top syw_xbar_progress

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_rr_arb.v
../../rtl/syw_xbar_lane.v
../../rtl/syw_xbar_out.v
../../rtl/syw_xbar.v
syw_xbar_progress.sv

# unbounded proofs by abc pdr of a bounded wait, at N_LINKS = 2
# posted: no distribution traffic, every request and direct lane within 64
# distribution: all traffic, every distribution request within 36
# all: all traffic, every request within 64 (fails, see the known issues)
[tasks]
posted
distribution
all

[options]
mode prove

[engines]
abc pdr

[script]
posted: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=1 -G BOUND=64
distribution: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=2 -G BOUND=36
all: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=0 -G BOUND=64
prep -top syw_xbar_progress

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_rr_arb.v
../../rtl/syw_xbar_lane.v
../../rtl/syw_xbar_out.v
../../rtl/syw_xbar.v
syw_xbar_progress.sv

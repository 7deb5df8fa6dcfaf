# bounded proofs by BMC of a bounded wait at N_LINKS = 2, so a request is
# checked only while it starts within depth - bound cycles of reset
# posted: no distribution traffic, every request and direct lane granted
#   within 48 cycles, depth 52 (fails, see the known issues)
# distribution: all traffic, every distribution request granted within 36
#   cycles, depth 42
# all: all traffic, every request within 48 cycles, depth 52 (fails, see
#   the known issues)
[tasks]
posted
distribution
all

[options]
mode bmc
posted: depth 52
distribution: depth 42
all: depth 52

[engines]
smtbmc boolector

[script]
posted: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=1 -G BOUND=48
distribution: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=2 -G BOUND=36
all: read_slang -I . syw_defs.vh syw_rr_arb.v syw_xbar_lane.v syw_xbar_out.v syw_xbar.v syw_xbar_progress.sv --top syw_xbar_progress -G TRAFFIC=0 -G BOUND=48
prep -top syw_xbar_progress

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_rr_arb.v
../../rtl/syw_xbar_lane.v
../../rtl/syw_xbar_out.v
../../rtl/syw_xbar.v
syw_xbar_progress.sv

# syw_xbar at full size, the tunnel queue input's lane bit forced high. The
# submodules are identical in both designs and are read as black boxes.

read_verilog -sv -lib -I gold/include gold/syw_fifo.v gold/syw_rr_arb.v gold/syw_xbar_lane.v gold/syw_xbar_out.v
read_verilog -sv -I gold/include gold/syw_xbar.v
chparam -set N_LINKS 24 syw_xbar
hierarchy -top syw_xbar
proc
opt_clean
rename syw_xbar gold
design -stash gold

read_verilog -sv -lib -I gate/include gate/syw_fifo.v gate/syw_rr_arb.v gate/syw_xbar_lane.v gate/syw_xbar_out.v
read_verilog -sv -I gate/include gate/syw_xbar.v
chparam -set N_LINKS 24 syw_xbar
hierarchy -top syw_xbar
proc
opt_clean
rename syw_xbar gate
design -stash gate

design -load gold
design -copy-from gate -as gate gate

# The changed wire is left unmatched, because a matched wire would give its
# readers in the gate the gold value and hide the change. The input ready of
# the tunnel queue must then match through the constant lane ready bit.
write_file blacklist <<EOT
lane_owned
EOT

# Each $equiv is proved over its input cone from matched registers. The
# change is combinational, so no invariant is needed.
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert

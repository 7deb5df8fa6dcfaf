# syw_route at full size, the reset value of lookup_reg in every table copy
# set to one. The arbiter and the table RAM are identical in both designs and
# are read as black boxes.

read_verilog -sv -lib -I gold/include gold/syw_rr_arb.v gold/syw_ram_1rw.v
read_verilog -sv -I gold/include gold/syw_ecc_enc.v gold/syw_ecc_dec.v
read_verilog -sv -I gold/include gold/syw_route.v
chparam -set N_LINKS 24 syw_route
hierarchy -top syw_route
proc
opt_clean
rename syw_route gold
design -stash gold

read_verilog -sv -lib -I gate/include gate/syw_rr_arb.v gate/syw_ram_1rw.v
read_verilog -sv -I gate/include gate/syw_ecc_enc.v gate/syw_ecc_dec.v
read_verilog -sv -I gate/include gate/syw_route.v
chparam -set N_LINKS 24 syw_route
hierarchy -top syw_route
proc
opt_clean
rename syw_route gate
design -stash gate

design -load gold
design -copy-from gate -as gate gate

# lookup_reg is left unmatched and traced one cycle back, where both sides
# either load take or are in reset, which also clears pick_reg. Its only
# reader gates pick_reg into resp_valid_next.
write_file blacklist <<EOT
g_copy[0].g_used.lookup_reg
g_copy[1].g_used.lookup_reg
g_copy[2].g_used.lookup_reg
g_copy[3].g_used.lookup_reg
EOT

equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 1
equiv_status -assert

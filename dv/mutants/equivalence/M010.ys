# syw_csr_global at full size, the compare that pulls K down to a new even
# C_TS changed from > to >=. The module has no submodules.

read_verilog -sv -I gold/include gold/syw_csr_global.v
chparam -set N_LINKS 24 syw_csr_global
hierarchy -top syw_csr_global
proc
opt_clean
rename syw_csr_global gold
design -stash gold

read_verilog -sv -I gate/include gate/syw_csr_global.v
chparam -set N_LINKS 24 syw_csr_global
hierarchy -top syw_csr_global
proc
opt_clean
rename syw_csr_global gate
design -stash gate

design -load gold
design -copy-from gate -as gate gate

# The changed compare has no name of its own, so nothing is left unmatched
# and k_next must be shown equal from k_reg and the written C_TS.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert

# bounded proof by BMC, depth 14 cycles from reset
[options]
mode bmc
depth 14

[engines]
smtbmc boolector

[script]
read_slang -I . syw_defs.vh syw_fifo.v syw_port_in.v syw_port_in_formal.sv --top syw_port_in_formal
prep -top syw_port_in_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_fifo.v
../../rtl/syw_port_in.v
syw_port_in_formal.sv

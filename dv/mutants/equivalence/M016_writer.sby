[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . syw_defs.vh syw_tun_rx_state.v gold_write.v gate_write.v tun_rx_write_pair.sv M016_writer_miter.sv --top m016_writer_miter
prep -top m016_writer_miter
# an array read past its end is undefined, and both sides must resolve it
# alike, as one netlist would
setundef -zero
memory_map
opt -fast

[files]
gold/include/syw_defs.vh
gold/include/syw_ram_tiling.vh
gold/syw_tun_rx_state.v
gold_write.v gold/syw_tun_rx_write.v
gate_write.v gate/syw_tun_rx_write.v
tun_rx_write_pair.sv
M016_writer_miter.sv

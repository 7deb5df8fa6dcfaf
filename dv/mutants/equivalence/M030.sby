# syw_tun_rx writer and state with four links, the reserved cell written for a
# context that is not open set to all ones. Every other unit of the receiver
# is replaced by free inputs, and run.py renames the mutated writer to
# syw_tun_rx_write_gate. Unbounded proof by k-induction, depth is the
# induction length.
[options]
mode prove
depth 2

# bitwuzla needs about a third of the solver time of yices or boolector here
[engines]
smtbmc bitwuzla

[script]
read_slang -I . syw_defs.vh syw_tun_rx_state.v gold_write.v gate_write.v tun_rx_write_pair.sv M030_miter.sv --top m030_miter
prep -top m030_miter
# an array read past its end is undefined, and both sides must resolve it
# alike, as one netlist would
setundef -zero
# the state unit's entry arrays as plain registers
memory_map
opt -fast

[files]
gold/include/syw_defs.vh
gold/include/syw_ram_tiling.vh
gold/syw_tun_rx_state.v
gold_write.v gold/syw_tun_rx_write.v
gate_write.v gate/syw_tun_rx_write.v
tun_rx_write_pair.sv
M030_miter.sv

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . syw_defs.vh gold_guard.v gate_guard.v M052_miter.sv --top m052_miter
prep -top m052_miter
memory_map
opt -fast

[files]
gold/include/syw_defs.vh
gold_guard.v gold/syw_guard.v
gate_guard.v gate/syw_guard.v
M052_miter.sv

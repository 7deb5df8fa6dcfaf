[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . syw_defs.vh gold_guard.v gate_guard.v M052_miter.sv --top m052_miter
prep -top m052_miter
# The induction lemma registers_equal in M052_miter.sv names every register
# of the guard, 43 named *_reg and the result queue. A register added to the
# guard changes these counts and stops the proof until the lemma names it.
select -assert-count 43 m052_miter/w:u_gold.*_reg
memory_map
opt -fast

[files]
gold/include/syw_defs.vh
gold_guard.v gold/syw_guard.v
gate_guard.v gate/syw_guard.v
M052_miter.sv

# unbounded proof by k-induction, depth is the induction length
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . syw_defs.vh syw_guard.v syw_guard_formal.sv --top syw_guard_formal
prep -top syw_guard_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/syw_guard.v
syw_guard_formal.sv

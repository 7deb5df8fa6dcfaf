# the harness holds no state, so bmc at depth 1 decides every data word and
# every flip of one width, and a pass is a complete proof
# w3: protocol field, w5 and w25: schedule mask at 4 and 24 links,
# w9 and w29: routing entry at 4 and 24 links
[tasks]
w3
w5
w9
w25
w29

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
w3: read_slang -I . syw_defs.vh syw_ecc_enc.v syw_ecc_dec.v syw_ecc_formal.sv --top syw_ecc_formal -G DATA_W=3
w5: read_slang -I . syw_defs.vh syw_ecc_enc.v syw_ecc_dec.v syw_ecc_formal.sv --top syw_ecc_formal -G DATA_W=5
w9: read_slang -I . syw_defs.vh syw_ecc_enc.v syw_ecc_dec.v syw_ecc_formal.sv --top syw_ecc_formal -G DATA_W=9
w25: read_slang -I . syw_defs.vh syw_ecc_enc.v syw_ecc_dec.v syw_ecc_formal.sv --top syw_ecc_formal -G DATA_W=25
w29: read_slang -I . syw_defs.vh syw_ecc_enc.v syw_ecc_dec.v syw_ecc_formal.sv --top syw_ecc_formal -G DATA_W=29
prep -top syw_ecc_formal

[files]
../../rtl/include/syw_defs.vh
../../rtl/include/syw_ecc_cover.vh
../../rtl/syw_ecc_enc.v
../../rtl/syw_ecc_dec.v
syw_ecc_formal.sv

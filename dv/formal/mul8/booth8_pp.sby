# Combinational, so depth 1 is a complete proof at each width
[tasks]
prove_w5 prove w5
prove_w6 prove w6
prove_w8 prove w8
cover_w6 cover w6
cover_w8 cover w8

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
w5: read_slang -G WIDTH=5 erm_booth8_pp.v fv_booth8_pp.sv --top fv_booth8_pp
w6: read_slang -G WIDTH=6 erm_booth8_pp.v fv_booth8_pp.sv --top fv_booth8_pp
w8: read_slang -G WIDTH=8 erm_booth8_pp.v fv_booth8_pp.sv --top fv_booth8_pp
prep -top fv_booth8_pp

[files]
../../../rtl/erm_booth8_pp.v
fv_booth8_pp.sv

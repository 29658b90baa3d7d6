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
w5: read_slang -G WIDTH=5 erm_booth_pp.v fv_booth_pp.sv --top fv_booth_pp
w6: read_slang -G WIDTH=6 erm_booth_pp.v fv_booth_pp.sv --top fv_booth_pp
w8: read_slang -G WIDTH=8 erm_booth_pp.v fv_booth_pp.sv --top fv_booth_pp
prep -top fv_booth_pp

[files]
../../../rtl/erm_booth_pp.v
fv_booth_pp.sv

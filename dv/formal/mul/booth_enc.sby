[tasks]
prove_w5 prove w5
prove_w6 prove w6
prove_w8 prove w8
prove_w12 prove w12
cover_w6 cover w6
cover_w8 cover w8

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
w5: read_slang -G WIDTH=5 erm_booth_enc.v fv_booth_enc.sv --top fv_booth_enc
w6: read_slang -G WIDTH=6 erm_booth_enc.v fv_booth_enc.sv --top fv_booth_enc
w8: read_slang -G WIDTH=8 erm_booth_enc.v fv_booth_enc.sv --top fv_booth_enc
w12: read_slang -G WIDTH=12 erm_booth_enc.v fv_booth_enc.sv --top fv_booth_enc
prep -top fv_booth_enc

[files]
../../../rtl/erm_booth_enc.v
fv_booth_enc.sv

# Combinational, so depth 1 is a complete proof at each width
[tasks]
prove_w5 prove w5
prove_w6 prove w6
prove_w8 prove w8
prove_w12 prove w12
prove_w53 prove w53
cover_w8 cover w8
cover_w53 cover w53

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
w5: read_slang -G WIDTH=5 erm_booth8_enc.v fv_booth8_enc.sv --top fv_booth8_enc
w6: read_slang -G WIDTH=6 erm_booth8_enc.v fv_booth8_enc.sv --top fv_booth8_enc
w8: read_slang -G WIDTH=8 erm_booth8_enc.v fv_booth8_enc.sv --top fv_booth8_enc
w12: read_slang -G WIDTH=12 erm_booth8_enc.v fv_booth8_enc.sv --top fv_booth8_enc
w53: read_slang -G WIDTH=53 erm_booth8_enc.v fv_booth8_enc.sv --top fv_booth8_enc
prep -top fv_booth8_enc

[files]
../../../rtl/erm_booth8_enc.v
fv_booth8_enc.sv

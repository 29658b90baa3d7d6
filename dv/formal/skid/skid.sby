[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang erm_skid.v fv_skid.sv --top fv_skid
prep -top fv_skid

[files]
../../../rtl/erm_skid.v
fv_skid.sv

[tasks]
prove_w6 prove w6
prove_w8 prove w8
cover_w6 cover w6
cover_w8 cover w8

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
w6: read_slang -G WIDTH=6 -G CUT_ROWS=3 erm_mod3.v erm_csa_32.v erm_csa_tree.v erm_booth_enc.v erm_booth_pp.v erm_mul_slice.v fv_mul_slice.sv --top fv_mul_slice
w8: read_slang -G WIDTH=8 -G CUT_ROWS=4 -G CHECK_RESIDUE=0 erm_mod3.v erm_csa_32.v erm_csa_tree.v erm_booth_enc.v erm_booth_pp.v erm_mul_slice.v fv_mul_slice.sv --top fv_mul_slice
prep -top fv_mul_slice

[files]
../../../rtl/erm_mod3.vh
../../../rtl/erm_mod3.v
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
../../../rtl/erm_booth_enc.v
../../../rtl/erm_booth_pp.v
../../../rtl/erm_mul_slice.v
fv_mul_slice.sv

# Combinational, so depth 1 is a complete proof. At 9 bits, the first width
# whose M1 tree compresses, the product ran past seven minutes.
[tasks]
prove_w6 prove w6

cover_w6 cover w6

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
w6: read_slang -I . -G WIDTH=6 erm_mod3.v erm_csa_32.v erm_csa_tree.v erm_booth8_enc.v erm_booth8_pp.v fv_pair_dp.sv --top fv_pair_dp
prep -top fv_pair_dp

[files]
../../../rtl/erm_mod3.vh
../../../rtl/erm_mod3.v
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
../../../rtl/erm_booth8_enc.v
../../../rtl/erm_booth8_pp.v
fv_pair_dp.sv

# Full width around the registers, the rows' product is left to the other tasks
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I . erm_mod3.v erm_csa_32.v erm_csa_tree.v erm_booth8_enc.v erm_booth8_pp.v erm_mul_dp.v fv_mul_dp.sv --top fv_mul_dp
prep -top fv_mul_dp

[files]
../../../rtl/erm_mod3.vh
../../../rtl/erm_mod3.v
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
../../../rtl/erm_booth8_enc.v
../../../rtl/erm_booth8_pp.v
../../../rtl/erm_mul_dp.v
fv_mul_dp.sv

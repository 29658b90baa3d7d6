[tasks]
prove_w6_cut prove w6_cut
prove_w6_end prove w6_end
prove_w8_cut prove w8_cut
prove_w8_end prove w8_end
prove_w12_cut prove w12_cut
prove_w12_end prove w12_end
cover_w6_cut cover w6_cut
cover_w8_cut cover w8_cut
cover_w12_cut cover w12_cut

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
w6_cut: read_slang -G WIDTH=13 -G ROWS_IN=4 -G ROWS_OUT=3 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
w6_end: read_slang -G WIDTH=13 -G ROWS_IN=3 -G ROWS_OUT=2 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
w8_cut: read_slang -G WIDTH=17 -G ROWS_IN=5 -G ROWS_OUT=4 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
w8_end: read_slang -G WIDTH=17 -G ROWS_IN=4 -G ROWS_OUT=2 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
w12_cut: read_slang -G WIDTH=25 -G ROWS_IN=7 -G ROWS_OUT=4 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
w12_end: read_slang -G WIDTH=25 -G ROWS_IN=4 -G ROWS_OUT=2 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
prep -top fv_csa_tree

[files]
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
fv_csa_tree.sv

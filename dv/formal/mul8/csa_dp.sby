# The two compressor trees of erm_mul_dp with its row counts. The M2 tree and
# one counter row are proved at the full 106 bits. The 19-row M1 tree times
# out past five minutes at every width from 4 bits up, so its routing of
# whole rows is proved at 2 and 3 bits, where a dropped or doubled row
# already changes the sum, and its counters by the full-width row task.
[tasks]
prove_m1_w2 prove m1_w2
prove_m1_w3 prove m1_w3
prove_m2_full prove m2_full
prove_row_full prove row_full
cover_m1_w3 cover m1_w3
cover_m2_full cover m2_full

[options]
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
m1_w2: read_slang -G WIDTH=2 -G ROWS_IN=19 -G ROWS_OUT=4 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
m1_w3: read_slang -G WIDTH=3 -G ROWS_IN=19 -G ROWS_OUT=4 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
m2_full: read_slang -G WIDTH=106 -G ROWS_IN=4 -G ROWS_OUT=2 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
row_full: read_slang -G WIDTH=106 -G ROWS_IN=3 -G ROWS_OUT=2 erm_csa_32.v erm_csa_tree.v fv_csa_tree.sv --top fv_csa_tree
prep -top fv_csa_tree

[files]
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
../mul/fv_csa_tree.sv

# INT4 dot unit at full width, bounded from a free register state
[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I . erm_mod3.v erm_csa_32.v erm_csa_tree.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
prep -top fv_dot4

[files]
../../../rtl/erm_dpas_defs.vh
../../../rtl/erm_mod3.vh
../../../rtl/erm_mod3.v
../../../rtl/erm_csa_32.v
../../../rtl/erm_csa_tree.v
../../../rtl/erm_dot4_lp.v
fv_dot4.sv

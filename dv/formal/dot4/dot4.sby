# Dot unit, bounded from a free register state, on INT4 rows and on E2M1
# rows (e2m1_*). The residue is proved with all 64 operand bits free. The
# pair and the quiet residue check are proved with two element positions free
# at a time and the others zero (pair_NN), because with three or more free
# elements neither finishes in useful time. Depth 4 adds a held step or a
# bubble to the two cycles from M0 to P0.
[tasks]
res prove
pair_01 prove
pair_23 prove
pair_45 prove
pair_67 prove
cover cover_mode
e2m1_res prove
e2m1_pair_01 prove
e2m1_pair_23 prove
e2m1_pair_45 prove
e2m1_pair_67 prove
e2m1_cover cover_mode

[options]
prove: mode bmc
prove: depth 4
cover_mode: mode cover
cover_mode: depth 5

[engines]
smtbmc bitwuzla

[script]
res: read_slang -I . -G CHECK=2 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
pair_01: read_slang -I . -G CHECK=5 -G FREE_ELEMS=3 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
pair_23: read_slang -I . -G CHECK=5 -G FREE_ELEMS=12 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
pair_45: read_slang -I . -G CHECK=5 -G FREE_ELEMS=48 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
pair_67: read_slang -I . -G CHECK=5 -G FREE_ELEMS=192 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
cover: read_slang -I . erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_res: read_slang -I . -G CHECK=2 -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_pair_01: read_slang -I . -G CHECK=5 -G FREE_ELEMS=3 -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_pair_23: read_slang -I . -G CHECK=5 -G FREE_ELEMS=12 -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_pair_45: read_slang -I . -G CHECK=5 -G FREE_ELEMS=48 -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_pair_67: read_slang -I . -G CHECK=5 -G FREE_ELEMS=192 -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
e2m1_cover: read_slang -I . -G E2M1=1 erm_mod3.v erm_dot4_lp.v fv_dot4.sv --top fv_dot4
prep -top fv_dot4

[files]
../../../rtl/erm_dpas_defs.vh
../../../rtl/erm_mod3.vh
../../../rtl/erm_mod3.v
../../../rtl/erm_dot4_lp.v
fv_dot4.sv

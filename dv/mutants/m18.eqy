# m18 against the unchanged tree, slice with the LP parameters
[gold]
read_verilog -Igold gold/erm_mod3.v gold/erm_csa_32.v gold/erm_csa_tree.v gold/erm_booth_enc.v gold/erm_booth_pp.v gold/erm_mul_slice.v
prep -top erm_mul_slice
flatten

[gate]
read_verilog -Igate gate/erm_mod3.v gate/erm_csa_32.v gate/erm_csa_tree.v gate/erm_booth_enc.v gate/erm_booth_pp.v gate/erm_mul_slice.v
prep -top erm_mul_slice
flatten

# One partition for the whole slice, per-net partitions take minutes
[collect *]
join *

[strategy sat]
use sat
depth 5

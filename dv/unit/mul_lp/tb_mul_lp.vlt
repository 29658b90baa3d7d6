`verilator_config
// Fault injection writes the slice registers through VPI. A register that
// misses these patterns fails the test, as its flip finds no handle.
public_flat_rw -module "erm_mul_slice" -var "slice_*_m1"
public_flat_rw -module "erm_mul_slice" -var "slice_*_q"
public_flat_rw -module "erm_dot4_lp" -var "dot_*"

`verilator_config
// The LP top-level coverage build leaves the 128 cells uninstrumented. With their points the
// build reached 7.4 GiB in its first step and was still growing when a shared machine ran
// out of memory. These files are counted by the cell and multiplier unit tests and the DP
// build.
coverage_off -file "rtl/erm_cell_lp.v"
coverage_off -file "rtl/erm_mul_lp.v"
coverage_off -file "rtl/erm_mul_slice.v"
coverage_off -file "rtl/erm_booth_enc.v"
coverage_off -file "rtl/erm_booth_pp.v"
coverage_off -file "rtl/erm_csa_tree.v"
coverage_off -file "rtl/erm_csa_32.v"
coverage_off -file "rtl/erm_unpack_lp.v"
coverage_off -file "rtl/erm_align_lp.v"
coverage_off -file "rtl/erm_add_lp.v"
coverage_off -file "rtl/erm_lzc.v"
coverage_off -file "rtl/erm_mod3.v"
coverage_off -file "rtl/erm_round_lp.v"
coverage_off -file "rtl/erm_sr_lp.v"
coverage_off -file "rtl/erm_dot4_lp.v"

`verilator_config
// Count the design only. Testbenches, checkers and the flip library stay uninstrumented.
coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*"

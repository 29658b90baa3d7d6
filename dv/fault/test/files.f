+incdir+rtl
dv/fault/test/flip_dut.v

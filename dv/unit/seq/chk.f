+incdir+rtl
rtl/erm_chk.v

+incdir+dv/unit
-f dv/unit/cell_lp/cell.f
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_cell_lp_sva.sv
dv/unit/cell_lp/tb_cell_lp.sv
--vpi
--public-flat-rw
dv/fault/erm_flip.cpp

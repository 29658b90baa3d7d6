# Bounded proofs, depth counted in cycles from reset. The small tasks use
# three slots and a four-row FIFO, the full tasks the shipped ten and 64.
[tasks]
small_acc small acc bmc
small_count small count bmc
small_watch small watch bmc
small_retire small retire bmc
small_port small port bmc
full_acc full acc bmc
full_count full count bmc
small_cover small cover

[options]
bmc: mode bmc
cover: mode cover
small_acc: depth 12
small_count: depth 12
small_port: depth 12
small_watch: depth 9
small_retire: depth 9
full: depth 10
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
acc: read_slang -I . -G CHECKS=1 erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
count: read_slang -I . -G CHECKS=2 erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
watch: read_slang -I . -G CHECKS=4 erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
retire: read_slang -I . -G CHECKS=8 erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
port: read_slang -I . -G CHECKS=16 erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
cover: read_slang -I . erm_ram_1r1w.v erm_drain.v fv_drain.sv --top fv_drain
prep -top fv_drain

[files]
../../../rtl/erm_ram_1r1w.v
../../../rtl/erm_drain.v
fv_drain.sv
full: ../../../rtl/erm_dpas_defs.vh
small: erm_dpas_defs.vh ${FV_SMALL_DEFS}

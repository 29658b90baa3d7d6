# Bounded proofs, depth counted in cycles from reset. The small tasks use
# three slots, the full tasks the shipped ten.
[tasks]
small_own small own bmc
small_fill small fill bmc
small_order small order bmc
small_progress small progress bmc
small_vote small vote bmc
full_own full own bmc
full_order full order bmc
small_cover small cover

[options]
bmc: mode bmc
cover: mode cover
small_own: depth 14
small_fill: depth 14
small_order: depth 14
small_vote: depth 14
small_progress: depth 24
full: depth 10
cover: depth 22

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
own: read_slang -I . -G CHECKS=1 erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
fill: read_slang -I . -G CHECKS=2 erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
order: read_slang -I . -G CHECKS=4 erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
progress: read_slang -I . -G CHECKS=8 erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
vote: read_slang -I . -G CHECKS=16 erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
cover: read_slang -I . erm_seq_slots.v erm_seq.v fv_seq.sv --top fv_seq
prep -top fv_seq
# Without this, yosys-witness fails to convert a counterexample of the
# harness arrays and the task ends in ERROR without a trace
memory_map
opt_clean

[files]
../../../rtl/erm_seq_slots.v
../../../rtl/erm_seq.v
fv_seq.sv
full: ../../../rtl/erm_dpas_defs.vh
small: erm_dpas_defs.vh ${FV_SMALL_DEFS}

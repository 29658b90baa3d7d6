# Unbounded at four LP lanes and two DP lanes, all eight stages and ten slots,
# with no preload mark, so the banks are not part of the proof. The cover
# tasks reach a packet of each layout whose last beat is written while the
# pointer names the other layout. LP takes about 10 minutes, DP about 5.
[tasks]
lp_prove lp prove
dp_prove dp prove
lp_cover lp cover
dp_cover dp cover

[options]
prove: mode prove
cover: mode cover
lp: depth 24
dp: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
lp: read_slang -I . -G VARIANT=0 -G LANES=4 --top fv_bt erm_stage_buf_vote.v erm_stage_buf_frame.v erm_skid.v erm_stage_buf_port.v erm_bhold.v fv_bt.sv
dp: read_slang -I . -G VARIANT=1 -G LANES=2 --top fv_bt erm_stage_buf_vote.v erm_stage_buf_frame.v erm_skid.v erm_stage_buf_port.v erm_bhold.v fv_bt.sv
prep -top fv_bt

[files]
../../../rtl/erm_dpas_defs.vh
../../../rtl/erm_stage_buf_vote.v
../../../rtl/erm_stage_buf_frame.v
../../../rtl/erm_skid.v
../../../rtl/erm_stage_buf_port.v
../../../rtl/erm_bhold.v
fv_bt.sv

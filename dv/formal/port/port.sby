[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . erm_stage_buf_vote.v erm_stage_buf_frame.v erm_skid.v erm_stage_buf_port.v fv_port.sv --top fv_port
prep -top fv_port

[files]
../../../rtl/erm_dpas_defs.vh
../../../rtl/erm_stage_buf_vote.v
../../../rtl/erm_stage_buf_frame.v
../../../rtl/erm_skid.v
../../../rtl/erm_stage_buf_port.v
fv_port.sv

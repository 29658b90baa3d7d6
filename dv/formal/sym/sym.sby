# Lane and row symmetry of two LP copies with two lanes and one or two
# stages, from reset through one instruction of one or two rows. The last
# beat of a two-row instruction with no stall leaves in cycle 29 with one
# stage and in cycle 33 with two. Both copies read the abstract lane cell
# of erm_cell_lp_abs.sv in place of erm_cell_lp, and both see the same free
# APB inputs in every cycle.
[tasks]
column_prove column col1 prove one
row_prove row row1 prove one
column_cover column col1 cover one
row_cover row row1 cover one
column2_prove column col2 prove two
row2_prove row row2 prove two
column2_cover column col2 cover two
row2_cover row row2 cover two

[options]
prove: mode bmc
cover: mode cover
one: depth 30
two: depth 34
# A guard against a hung solver only. The limit is wall time, and make ci runs
# the proofs at low priority beside the tests, where a task can take ten times
# its process time.
timeout 3600

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
col1: read_slang -I . -G MODE=0 -G STAGES=1 -G LANE1=0 -G LANE2=1 --top fv_sym erm_ram_1r1w.v erm_rst_sync.v erm_stage_buf_vote.v erm_skid.v erm_seq_slots.v erm_seq.v erm_stage_buf_frame.v erm_stage_buf_port.v erm_stage_buf.v erm_bhold.v erm_stage.v erm_chk.v erm_drain.v erm_apb_regs.v erm_ctl.v erm_dpas.v erm_cell_lp_abs.sv sym_lane_swap.sv sym_check.sv fv_sym.sv
col2: read_slang -I . -G MODE=0 -G STAGES=2 -G LANE1=0 -G LANE2=1 --top fv_sym erm_ram_1r1w.v erm_rst_sync.v erm_stage_buf_vote.v erm_skid.v erm_seq_slots.v erm_seq.v erm_stage_buf_frame.v erm_stage_buf_port.v erm_stage_buf.v erm_bhold.v erm_stage.v erm_chk.v erm_drain.v erm_apb_regs.v erm_ctl.v erm_dpas.v erm_cell_lp_abs.sv sym_lane_swap.sv sym_check.sv fv_sym.sv
row1: read_slang -I . -G MODE=1 -G STAGES=1 -G ROW1=0 -G ROW2=1 --top fv_sym erm_ram_1r1w.v erm_rst_sync.v erm_stage_buf_vote.v erm_skid.v erm_seq_slots.v erm_seq.v erm_stage_buf_frame.v erm_stage_buf_port.v erm_stage_buf.v erm_bhold.v erm_stage.v erm_chk.v erm_drain.v erm_apb_regs.v erm_ctl.v erm_dpas.v erm_cell_lp_abs.sv sym_lane_swap.sv sym_check.sv fv_sym.sv
row2: read_slang -I . -G MODE=1 -G STAGES=2 -G ROW1=0 -G ROW2=1 --top fv_sym erm_ram_1r1w.v erm_rst_sync.v erm_stage_buf_vote.v erm_skid.v erm_seq_slots.v erm_seq.v erm_stage_buf_frame.v erm_stage_buf_port.v erm_stage_buf.v erm_bhold.v erm_stage.v erm_chk.v erm_drain.v erm_apb_regs.v erm_ctl.v erm_dpas.v erm_cell_lp_abs.sv sym_lane_swap.sv sym_check.sv fv_sym.sv
prep -top fv_sym
# Registers and RAM rows without reset start at zero in both copies, which
# keeps the copies alike bit for bit
memory_map
opt_clean
setundef -init -zero

[files]
../../../rtl/erm_ram_1r1w.v
../../../rtl/erm_rst_sync.v
../../../rtl/erm_stage_buf_vote.v
../../../rtl/erm_skid.v
../../../rtl/erm_seq_slots.v
../../../rtl/erm_seq.v
../../../rtl/erm_stage_buf_frame.v
../../../rtl/erm_stage_buf_port.v
../../../rtl/erm_stage_buf.v
../../../rtl/erm_bhold.v
../../../rtl/erm_stage.v
../../../rtl/erm_chk.v
../../../rtl/erm_drain.v
../../../rtl/erm_apb_regs.v
../../../rtl/erm_ctl.v
../../../rtl/erm_dpas.v
erm_cell_lp_abs.sv
sym_lane_swap.sv
sym_check.sv
fv_sym.sv
erm_dpas_defs.vh ${FV_SYM_DEFS}

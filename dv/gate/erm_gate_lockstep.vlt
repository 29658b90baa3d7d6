`verilator_config

// Generated cell models
// Yosys writes each Liberty flop with its set or reset net both in the
// sensitivity list and in the body, which Verilator reports for every flop
lint_off -rule SYNCASYNCNET -file "*asap7_cells.v"

// The lockstep finds the first clock edge in reset by sampling rst_n, which
// the design uses as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*dv/tb/erm_tb_top.sv" -match "*'erm_tb_top.rst_n'"

// Top-level testbench
// Its own builds show these too. The fault testbench reads only the slot and
// row fields of the truncated sideband, and the replay index is a flag.
lint_off -rule BLKSEQ -file "*dv/tb/erm_tb_review.svh"
lint_off -rule BLKSEQ -file "*dv/tb/erm_tb_review_live.svh"
lint_off -rule MULTIDRIVENPROC -file "*dv/tb/erm_tb_fault.sv" -match "*'served*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/erm_tb_fault.sv" -match "*Assign RHS's COND generates*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/erm_tb_review_live.svh" -match "*'replay_index'*"

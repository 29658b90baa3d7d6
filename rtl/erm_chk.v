module erm_chk #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8,
    parameter integer STEPS = 6
) (
    input wire clk,
    input wire rst_n,

    // Issue, cycle t0
    input wire       seq_iss_valid,
    input wire [3:0] seq_iss_slot,
    input wire [2:0] seq_iss_row,
    input wire [7:0] seq_iss_isn,
    input wire       seq_iss_poison,

    // Slot allocation
    input wire        seq_alloc_valid,
    input wire [3:0]  seq_alloc_slot,
    input wire [79:0] seq_slot_tags,

    // Stage records, stage s step j at index s * STEPS + j
    input wire [STAGES*STEPS-1:0]   stg_rec_det,
    input wire [STAGES*STEPS*4-1:0] stg_rec_lane,
    input wire [STAGES*STEPS*4-1:0] stg_rec_type,

    // Drain record and expected row
    input wire       drn_rec_det,
    input wire [3:0] drn_rec_type,
    input wire [3:0] drn_exp_slot,
    input wire [2:0] drn_exp_row,
    input wire       drn_fifo_err,
    input wire [3:0] drn_fifo_err_slot,
    input wire [2:0] drn_fifo_err_row,

    // Restart to the sequencer, registered
    output wire       chk_restart_valid,
    output wire [3:0] chk_restart_slot,
    output wire [2:0] chk_restart_row,
    output wire       chk_restart_poison,

    // History taps for the drain
    output wire       chk_harr_valid,
    output wire       chk_harr_live,
    output wire [3:0] chk_harr_slot,
    output wire [2:0] chk_harr_row,
    output wire [7:0] chk_harr_isn,
    output wire       chk_harr_ok,
    output wire       chk_hacc_valid,
    output wire       chk_hacc_live,
    output wire       chk_hacc_poison,
    output wire [3:0] chk_hacc_slot,
    output wire [2:0] chk_hacc_row,
    output wire       chk_hacc_ok,

    output wire [9:0] chk_replayed,

    // Error log and events, registered
    output wire       chk_log_valid,
    output wire [7:0] chk_log_tag,
    output wire [3:0] chk_log_slot,
    output wire [2:0] chk_log_row,
    output wire [3:0] chk_log_stage,
    output wire [3:0] chk_log_lane,
    output wire [3:0] chk_log_type,
    output wire       chk_uncorr_evt
);

endmodule

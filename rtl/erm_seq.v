module erm_seq #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8
) (
    input wire clk,
    input wire rst_n,

    // Command stream
    input  wire        seq_cmd_valid,
    output wire        seq_cmd_ready,
    input  wire [63:0] seq_cmd_data,
    input  wire        reg_enable,

    // Operand fill pointers
    output wire       seq_afill_valid,
    output wire [3:0] seq_afill_slot,
    output wire [7:0] seq_afill_tag,
    output wire [3:0] seq_afill_beats,
    input  wire       sbuf_adone,
    input  wire       sbuf_abad,
    output wire       seq_bfill_valid,
    output wire [3:0] seq_bfill_slot,
    output wire [7:0] seq_bfill_tag,
    output wire [3:0] seq_bfill_beats,
    input  wire       sbuf_bdone,
    input  wire       sbuf_bbad,
    output wire       seq_cfill_valid,
    output wire [3:0] seq_cfill_slot,
    output wire [7:0] seq_cfill_tag,
    output wire [3:0] seq_cfill_beats,
    input  wire       sbuf_cdone,
    input  wire       sbuf_cbad,

    // Slot allocation notice
    output wire       seq_alloc_valid,
    output wire [3:0] seq_alloc_slot,
    output wire [3:0] seq_alloc_rows,
    output wire [7:0] seq_alloc_tag,
    output wire [79:0] seq_slot_tags,

    // Result credits
    input  wire [6:0] drn_cred_avail,
    output wire       seq_cred_take,
    output wire [3:0] seq_cred_num,

    // Issue, cycle t0
    output wire       seq_iss_valid,
    output wire [3:0] seq_iss_slot,
    output wire [2:0] seq_iss_row,
    output wire [7:0] seq_iss_isn,
    output wire       seq_iss_poison,
    output wire       seq_iss_czero,

    // Row sideband at stage 0, cycle t0 + 2
    output wire [33:0] seq_sb,

    // Restart
    input wire       chk_restart_valid,
    input wire [3:0] chk_restart_slot,
    input wire [2:0] chk_restart_row,
    input wire       chk_restart_poison,

    // Retire
    input wire       drn_retire_valid,
    input wire [3:0] drn_retire_slot,

    // Status
    output wire       seq_idle,
    output wire [3:0] seq_slots_used,
    output wire       seq_illegal_evt,
    output wire       seq_state_err
);

endmodule

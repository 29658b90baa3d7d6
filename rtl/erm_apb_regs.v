module erm_apb_regs #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire reg_enable,

    // Status
    input wire       seq_idle,
    input wire [3:0] seq_slots_used,
    input wire       drn_empty,

    // Events
    input wire [9:0] pe_evt,
    input wire       drn_retire_valid,
    input wire [3:0] drn_retire_slot,
    input wire       drn_retire_poison,
    input wire [3:0] drn_retire_flags,
    input wire [9:0] chk_replayed,
    input wire       chk_log_valid,
    input wire [7:0] chk_log_tag,
    input wire [3:0] chk_log_slot,
    input wire [2:0] chk_log_row,
    input wire [3:0] chk_log_stage,
    input wire [3:0] chk_log_lane,
    input wire [3:0] chk_log_type,
    input wire       chk_uncorr_evt,

    output wire irq
);

endmodule

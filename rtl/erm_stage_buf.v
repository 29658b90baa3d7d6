module erm_stage_buf #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer A_W = 256,
    parameter integer C_W = 512
) (
    input wire clk,
    input wire rst_n,

    // A port
    input  wire           s_a_tvalid,
    output wire           s_a_tready,
    input  wire [A_W-1:0] s_a_tdata,
    input  wire           s_a_tlast,
    input  wire [7:0]     s_a_tid,

    // B port
    input  wire         s_b_tvalid,
    output wire         s_b_tready,
    input  wire [511:0] s_b_tdata,
    input  wire         s_b_tlast,
    input  wire [7:0]   s_b_tid,

    // C port
    input  wire           s_c_tvalid,
    output wire           s_c_tready,
    input  wire [C_W-1:0] s_c_tdata,
    input  wire           s_c_tlast,
    input  wire [7:0]     s_c_tid,

    // Fill pointers
    input  wire       seq_afill_valid,
    input  wire [3:0] seq_afill_slot,
    input  wire [7:0] seq_afill_tag,
    input  wire [3:0] seq_afill_beats,
    output wire       sbuf_adone,
    output wire       sbuf_abad,
    input  wire       seq_bfill_valid,
    input  wire [3:0] seq_bfill_slot,
    input  wire [7:0] seq_bfill_tag,
    input  wire [3:0] seq_bfill_beats,
    output wire       sbuf_bdone,
    output wire       sbuf_bbad,
    input  wire       seq_cfill_valid,
    input  wire [3:0] seq_cfill_slot,
    input  wire [7:0] seq_cfill_tag,
    input  wire [3:0] seq_cfill_beats,
    output wire       sbuf_cdone,
    output wire       sbuf_cbad,

    // Held B write
    output wire         sbuf_bwr_valid,
    output wire [3:0]   sbuf_bwr_slot,
    output wire [2:0]   sbuf_bwr_beat,
    output wire [511:0] sbuf_bwr_data,
    output wire [63:0]  sbuf_bwr_par,

    // Hold RAM read, cycle t0
    input wire       seq_iss_valid,
    input wire [3:0] seq_iss_slot,
    input wire [2:0] seq_iss_row,
    input wire       seq_iss_czero,

    // Stage 0 operands: A at t0 + 2, C at t0 + 2 + M_LAT
    output wire [A_W-1:0]               sbuf_a_row,
    output wire [A_W/8-1:0]             sbuf_apar_row,
    output wire [LANES*LANE_W-1:0]   sbuf_c_row,
    output wire [LANES*LANE_W/8-1:0] sbuf_cpar_row,

    // Protocol error events
    output wire [9:0] sbuf_pe_evt
);

endmodule

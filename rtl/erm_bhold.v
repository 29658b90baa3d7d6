module erm_bhold #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer STAGE = 0
) (
    input wire clk,
    input wire rst_n,

    // Held B write from the B port
    input wire         bh_wr_valid,
    input wire [3:0]   bh_wr_slot,
    input wire [2:0]   bh_wr_beat,
    input wire [511:0] bh_wr_data,
    input wire [63:0]  bh_wr_par,

    // Stage input sideband, preload fields
    input wire [33:0] bh_sb,

    // Banks
    output wire [LANES*LANE_W-1:0]   bh_bank0_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank0_par,
    output wire [3:0]                bh_bank0_tag,
    output wire                      bh_bank0_tagpar,
    output wire [LANES*LANE_W-1:0]   bh_bank1_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank1_par,
    output wire [3:0]                bh_bank1_tag,
    output wire                      bh_bank1_tagpar
);

endmodule

module erm_stage #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer A_W = 256,
    parameter integer M_LAT = 2,
    parameter integer STEPS = 6,
    parameter integer STAGE = 0
) (
    input wire clk,
    input wire rst_n,

    // Row sideband and A beat, cycle M0
    input wire [33:0]      stg_sb_in,
    input wire [A_W-1:0]   stg_a_in,
    input wire [A_W/8-1:0] stg_apar_in,

    // Incoming partial, cycle P0
    input wire [LANES*LANE_W-1:0]   stg_p_in,
    input wire [LANES*LANE_W/8-1:0] stg_ppar_in,
    input wire [3:0]                stg_flags_in,
    input wire                      stg_failed_in,
    input wire                      stg_fpar_in,

    // B banks of this stage
    input wire [LANES*LANE_W-1:0]   bh_bank0_data,
    input wire [LANES*LANE_W/8-1:0] bh_bank0_par,
    input wire [3:0]                bh_bank0_tag,
    input wire                      bh_bank0_tagpar,
    input wire [LANES*LANE_W-1:0]   bh_bank1_data,
    input wire [LANES*LANE_W/8-1:0] bh_bank1_par,
    input wire [3:0]                bh_bank1_tag,
    input wire                      bh_bank1_tagpar,

    // Sideband and A beat to the next stage, L cycles later
    output wire [33:0]      stg_sb_out,
    output wire [A_W-1:0]   stg_a_out,
    output wire [A_W/8-1:0] stg_apar_out,

    // Outgoing partial, registered at the end of P3
    output wire [LANES*LANE_W-1:0]   stg_p_out,
    output wire [LANES*LANE_W/8-1:0] stg_ppar_out,
    output wire [3:0]                stg_flags_out,
    output wire                      stg_failed_out,
    output wire                      stg_fpar_out,

    // Detection records, one per step, registered
    output wire [STEPS-1:0]   stg_rec_det,
    output wire [STEPS*4-1:0] stg_rec_lane,
    output wire [STEPS*4-1:0] stg_rec_type
);

endmodule

// Synthesis part: one stage wrapper with its held B store
module erm_syn_stage #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 4,
    parameter integer STAGE = 0,
    // Derived widths, not to be overridden
    parameter integer LANE_W = (VARIANT == 1) ? 64 : 32,
    parameter integer A_W = (VARIANT == 1) ? 512 : 256,
    parameter integer M_LAT = (VARIANT == 1) ? 3 : 2,
    parameter integer STEPS = M_LAT + 4
) (
    input wire clk,
    input wire rst_n,

    // Held B write
    input wire         bh_wr_valid,
    input wire [  3:0] bh_wr_slot,
    input wire [  2:0] bh_wr_beat,
    input wire         bh_wr_bt,
    input wire [511:0] bh_wr_data,
    input wire [ 63:0] bh_wr_par,
    input wire [ 31:0] bh_wr_scale,
    input wire [  3:0] bh_wr_spar,

    // Stage inputs
    input wire [              51:0] stg_sb_in,
    input wire [           A_W-1:0] stg_a_in,
    input wire [         A_W/8-1:0] stg_apar_in,
    input wire [              15:0] stg_ascale_in,
    input wire [               1:0] stg_aspar_in,
    input wire [  LANES*LANE_W-1:0] stg_p_in,
    input wire [LANES*LANE_W/8-1:0] stg_ppar_in,
    input wire [               3:0] stg_flags_in,
    input wire                      stg_failed_in,
    input wire                      stg_fpar_in,

    // Stage outputs
    output wire [              51:0] stg_sb_out,
    output wire [           A_W-1:0] stg_a_out,
    output wire [         A_W/8-1:0] stg_apar_out,
    output wire [              15:0] stg_ascale_out,
    output wire [               1:0] stg_aspar_out,
    output wire [  LANES*LANE_W-1:0] stg_p_out,
    output wire [LANES*LANE_W/8-1:0] stg_ppar_out,
    output wire [               3:0] stg_flags_out,
    output wire                      stg_failed_out,
    output wire                      stg_fpar_out,
    output wire [         STEPS-1:0] stg_rec_det,
    output wire [       STEPS*4-1:0] stg_rec_lane,
    output wire [       STEPS*4-1:0] stg_rec_type
);

  localparam integer P_W = LANES * LANE_W;
  localparam integer PP_W = P_W / 8;
  localparam integer S_W = LANES * 8;

  wire [  P_W-1:0] bank0_data;
  wire [ PP_W-1:0] bank0_par;
  wire [  S_W-1:0] bank0_scale;
  wire [LANES-1:0] bank0_spar;
  wire [      3:0] bank0_tag;
  wire             bank0_tagpar;
  wire [  P_W-1:0] bank1_data;
  wire [ PP_W-1:0] bank1_par;
  wire [  S_W-1:0] bank1_scale;
  wire [LANES-1:0] bank1_spar;
  wire [      3:0] bank1_tag;
  wire             bank1_tagpar;

  erm_bhold #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .STAGE  (STAGE)
  ) u_bhold (
      .clk            (clk),
      .rst_n          (rst_n),
      .bh_wr_valid    (bh_wr_valid),
      .bh_wr_slot     (bh_wr_slot),
      .bh_wr_beat     (bh_wr_beat),
      .bh_wr_bt       (bh_wr_bt),
      .bh_wr_data     (bh_wr_data),
      .bh_wr_par      (bh_wr_par),
      .bh_wr_scale    (bh_wr_scale),
      .bh_wr_spar     (bh_wr_spar),
      .bh_sb          (stg_sb_in),
      .bh_bank0_data  (bank0_data),
      .bh_bank0_par   (bank0_par),
      .bh_bank0_scale (bank0_scale),
      .bh_bank0_spar  (bank0_spar),
      .bh_bank0_tag   (bank0_tag),
      .bh_bank0_tagpar(bank0_tagpar),
      .bh_bank1_data  (bank1_data),
      .bh_bank1_par   (bank1_par),
      .bh_bank1_scale (bank1_scale),
      .bh_bank1_spar  (bank1_spar),
      .bh_bank1_tag   (bank1_tag),
      .bh_bank1_tagpar(bank1_tagpar)
  );

  erm_stage #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .A_W    (A_W),
      .M_LAT  (M_LAT),
      .STEPS  (STEPS),
      .STAGE  (STAGE)
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .stg_sb_in      (stg_sb_in),
      .stg_a_in       (stg_a_in),
      .stg_apar_in    (stg_apar_in),
      .stg_ascale_in  (stg_ascale_in),
      .stg_aspar_in   (stg_aspar_in),
      .stg_p_in       (stg_p_in),
      .stg_ppar_in    (stg_ppar_in),
      .stg_flags_in   (stg_flags_in),
      .stg_failed_in  (stg_failed_in),
      .stg_fpar_in    (stg_fpar_in),
      .bh_bank0_data  (bank0_data),
      .bh_bank0_par   (bank0_par),
      .bh_bank0_scale (bank0_scale),
      .bh_bank0_spar  (bank0_spar),
      .bh_bank0_tag   (bank0_tag),
      .bh_bank0_tagpar(bank0_tagpar),
      .bh_bank1_data  (bank1_data),
      .bh_bank1_par   (bank1_par),
      .bh_bank1_scale (bank1_scale),
      .bh_bank1_spar  (bank1_spar),
      .bh_bank1_tag   (bank1_tag),
      .bh_bank1_tagpar(bank1_tagpar),
      .stg_sb_out     (stg_sb_out),
      .stg_a_out      (stg_a_out),
      .stg_apar_out   (stg_apar_out),
      .stg_ascale_out (stg_ascale_out),
      .stg_aspar_out  (stg_aspar_out),
      .stg_p_out      (stg_p_out),
      .stg_ppar_out   (stg_ppar_out),
      .stg_flags_out  (stg_flags_out),
      .stg_failed_out (stg_failed_out),
      .stg_fpar_out   (stg_fpar_out),
      .stg_rec_det    (stg_rec_det),
      .stg_rec_lane   (stg_rec_lane),
      .stg_rec_type   (stg_rec_type)
  );

endmodule

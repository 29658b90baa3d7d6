// Ermine-DPAS top level, the control part beside the stage array
module erm_dpas #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8,
    // Derived port widths, not to be overridden
    parameter integer A_W = (VARIANT == 1) ? 512 : 256,
    parameter integer C_W = (VARIANT == 1) ? 256 : 512
) (
    input wire clk,
    input wire rst_n,

    // Command
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [63:0] s_cmd_data,

    // A operand
    input  wire           s_a_tvalid,
    output wire           s_a_tready,
    input  wire [A_W-1:0] s_a_tdata,
    input  wire           s_a_tlast,
    input  wire [    7:0] s_a_tid,
    input  wire [   15:0] s_a_tuser,

    // B operand
    input  wire         s_b_tvalid,
    output wire         s_b_tready,
    input  wire [511:0] s_b_tdata,
    input  wire         s_b_tlast,
    input  wire [  7:0] s_b_tid,
    input  wire [ 31:0] s_b_tuser,

    // C operand
    input  wire           s_c_tvalid,
    output wire           s_c_tready,
    input  wire [C_W-1:0] s_c_tdata,
    input  wire           s_c_tlast,
    input  wire [    7:0] s_c_tid,

    // Result
    output wire         m_r_tvalid,
    input  wire         m_r_tready,
    output wire [511:0] m_r_tdata,
    output wire [ 80:0] m_r_tuser,
    output wire         m_r_tlast,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  `include "erm_dpas_defs.vh"

  localparam integer LANE_W = (VARIANT == ERM_VARIANT_DP) ? 64 : 32;
  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam integer STEPS = M_LAT + ERM_L;
  localparam integer P_W = LANES * LANE_W;
  localparam integer PP_W = P_W / 8;
  localparam integer S_W = LANES * ERM_SCALE_W;

  wire                      rst_n_int;

  // Control part outputs
  wire [              51:0] seq_sb;
  wire                      sbuf_bwr_valid;
  wire [               3:0] sbuf_bwr_slot;
  wire [               2:0] sbuf_bwr_beat;
  wire                      sbuf_bwr_bt;
  wire [             511:0] sbuf_bwr_data;
  wire [              63:0] sbuf_bwr_par;
  wire [              31:0] sbuf_bwr_scale;
  wire [               3:0] sbuf_bwr_spar;
  wire [           A_W-1:0] sbuf_a_row;
  wire [         A_W/8-1:0] sbuf_apar_row;
  wire [              15:0] sbuf_ascale_row;
  wire [               1:0] sbuf_aspar_row;
  wire [           P_W-1:0] sbuf_c_row;
  wire [          PP_W-1:0] sbuf_cpar_row;

  // Stage chain, index s is the input of stage s
  wire [              51:0] chain_sb        [0:STAGES];
  wire [           A_W-1:0] chain_a         [0:STAGES];
  wire [         A_W/8-1:0] chain_apar      [0:STAGES];
  wire [              15:0] chain_ascale    [0:STAGES];
  wire [               1:0] chain_aspar     [0:STAGES];
  wire [           P_W-1:0] chain_p         [0:STAGES];
  wire [          PP_W-1:0] chain_ppar      [0:STAGES];
  wire [               3:0] chain_flags     [0:STAGES];
  wire                      chain_failed    [0:STAGES];
  wire                      chain_fpar      [0:STAGES];

  wire [  STAGES*STEPS-1:0] stg_rec_det;
  wire [STAGES*STEPS*4-1:0] stg_rec_lane;
  wire [STAGES*STEPS*4-1:0] stg_rec_type;

  // Control and staging
  erm_ctl #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .STAGES (STAGES),
      .LANE_W (LANE_W),
      .STEPS  (STEPS)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (s_cmd_ready),
      .s_cmd_data     (s_cmd_data),
      .s_a_tvalid     (s_a_tvalid),
      .s_a_tready     (s_a_tready),
      .s_a_tdata      (s_a_tdata),
      .s_a_tlast      (s_a_tlast),
      .s_a_tid        (s_a_tid),
      .s_a_tuser      (s_a_tuser),
      .s_b_tvalid     (s_b_tvalid),
      .s_b_tready     (s_b_tready),
      .s_b_tdata      (s_b_tdata),
      .s_b_tlast      (s_b_tlast),
      .s_b_tid        (s_b_tid),
      .s_b_tuser      (s_b_tuser),
      .s_c_tvalid     (s_c_tvalid),
      .s_c_tready     (s_c_tready),
      .s_c_tdata      (s_c_tdata),
      .s_c_tlast      (s_c_tlast),
      .s_c_tid        (s_c_tid),
      .m_r_tvalid     (m_r_tvalid),
      .m_r_tready     (m_r_tready),
      .m_r_tdata      (m_r_tdata),
      .m_r_tuser      (m_r_tuser),
      .m_r_tlast      (m_r_tlast),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .rst_n_sync     (rst_n_int),
      .sbuf_bwr_valid (sbuf_bwr_valid),
      .sbuf_bwr_slot  (sbuf_bwr_slot),
      .sbuf_bwr_beat  (sbuf_bwr_beat),
      .sbuf_bwr_bt    (sbuf_bwr_bt),
      .sbuf_bwr_data  (sbuf_bwr_data),
      .sbuf_bwr_par   (sbuf_bwr_par),
      .sbuf_bwr_scale (sbuf_bwr_scale),
      .sbuf_bwr_spar  (sbuf_bwr_spar),
      .seq_sb         (seq_sb),
      .sbuf_a_row     (sbuf_a_row),
      .sbuf_apar_row  (sbuf_apar_row),
      .sbuf_ascale_row(sbuf_ascale_row),
      .sbuf_aspar_row (sbuf_aspar_row),
      .sbuf_c_row     (sbuf_c_row),
      .sbuf_cpar_row  (sbuf_cpar_row),
      .drn_sb_in      (chain_sb[STAGES]),
      .drn_p_in       (chain_p[STAGES]),
      .drn_ppar_in    (chain_ppar[STAGES]),
      .drn_flags_in   (chain_flags[STAGES]),
      .drn_failed_in  (chain_failed[STAGES]),
      .drn_fpar_in    (chain_fpar[STAGES]),
      .stg_rec_det    (stg_rec_det),
      .stg_rec_lane   (stg_rec_lane),
      .stg_rec_type   (stg_rec_type)
  );

  // Stage 0 inputs
  assign chain_sb[0] = seq_sb;
  assign chain_a[0] = sbuf_a_row;
  assign chain_apar[0] = sbuf_apar_row;
  assign chain_ascale[0] = sbuf_ascale_row;
  assign chain_aspar[0] = sbuf_aspar_row;
  assign chain_p[0] = sbuf_c_row;
  assign chain_ppar[0] = sbuf_cpar_row;
  assign chain_flags[0] = 4'b0000;
  assign chain_failed[0] = 1'b0;
  assign chain_fpar[0] = 1'b0;

  // Array
  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < STAGES; stage_idx = stage_idx + 1) begin : g_stage
      wire [P_W-1:0] bank0_data;
      wire [PP_W-1:0] bank0_par;
      wire [S_W-1:0] bank0_scale;
      wire [LANES-1:0] bank0_spar;
      wire [3:0] bank0_tag;
      wire bank0_tagpar;
      wire [P_W-1:0] bank1_data;
      wire [PP_W-1:0] bank1_par;
      wire [S_W-1:0] bank1_scale;
      wire [LANES-1:0] bank1_spar;
      wire [3:0] bank1_tag;
      wire bank1_tagpar;

      erm_bhold #(
          .VARIANT(VARIANT),
          .LANES  (LANES),
          .LANE_W (LANE_W),
          .STAGE  (stage_idx)
      ) u_bhold (
          .clk            (clk),
          .rst_n          (rst_n_int),
          .bh_wr_valid    (sbuf_bwr_valid),
          .bh_wr_slot     (sbuf_bwr_slot),
          .bh_wr_beat     (sbuf_bwr_beat),
          .bh_wr_bt       (sbuf_bwr_bt),
          .bh_wr_data     (sbuf_bwr_data),
          .bh_wr_par      (sbuf_bwr_par),
          .bh_wr_scale    (sbuf_bwr_scale),
          .bh_wr_spar     (sbuf_bwr_spar),
          .bh_sb          (chain_sb[stage_idx]),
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
          .STAGE  (stage_idx)
      ) u_stage (
          .clk            (clk),
          .rst_n          (rst_n_int),
          .stg_sb_in      (chain_sb[stage_idx]),
          .stg_a_in       (chain_a[stage_idx]),
          .stg_apar_in    (chain_apar[stage_idx]),
          .stg_ascale_in  (chain_ascale[stage_idx]),
          .stg_aspar_in   (chain_aspar[stage_idx]),
          .stg_p_in       (chain_p[stage_idx]),
          .stg_ppar_in    (chain_ppar[stage_idx]),
          .stg_flags_in   (chain_flags[stage_idx]),
          .stg_failed_in  (chain_failed[stage_idx]),
          .stg_fpar_in    (chain_fpar[stage_idx]),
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
          .stg_sb_out     (chain_sb[stage_idx+1]),
          .stg_a_out      (chain_a[stage_idx+1]),
          .stg_apar_out   (chain_apar[stage_idx+1]),
          .stg_ascale_out (chain_ascale[stage_idx+1]),
          .stg_aspar_out  (chain_aspar[stage_idx+1]),
          .stg_p_out      (chain_p[stage_idx+1]),
          .stg_ppar_out   (chain_ppar[stage_idx+1]),
          .stg_flags_out  (chain_flags[stage_idx+1]),
          .stg_failed_out (chain_failed[stage_idx+1]),
          .stg_fpar_out   (chain_fpar[stage_idx+1]),
          .stg_rec_det    (stg_rec_det[stage_idx*STEPS+:STEPS]),
          .stg_rec_lane   (stg_rec_lane[stage_idx*STEPS*4+:STEPS*4]),
          .stg_rec_type   (stg_rec_type[stage_idx*STEPS*4+:STEPS*4])
      );
    end
  endgenerate

endmodule

// Bound checker for erm_stage
module erm_stage_sva #(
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

    input wire [       51:0] stg_sb_in,
    input wire [    A_W-1:0] stg_a_in,
    input wire [  A_W/8-1:0] stg_apar_in,
    input wire [       15:0] stg_ascale_in,
    input wire [        1:0] stg_aspar_in,
    input wire [        3:0] stg_flags_in,
    input wire               stg_failed_in,
    input wire               stg_fpar_in,
    input wire [        3:0] bh_bank0_tag,
    input wire               bh_bank0_tagpar,
    input wire [        3:0] bh_bank1_tag,
    input wire               bh_bank1_tagpar,
    input wire [LANES*8-1:0] bh_bank0_scale,
    input wire [  LANES-1:0] bh_bank0_spar,
    input wire [LANES*8-1:0] bh_bank1_scale,
    input wire [  LANES-1:0] bh_bank1_spar,
    input wire [       51:0] stg_sb_out,
    input wire [    A_W-1:0] stg_a_out,
    input wire [  A_W/8-1:0] stg_apar_out,
    input wire [       15:0] stg_ascale_out,
    input wire [        1:0] stg_aspar_out,
    input wire [        3:0] stg_flags_out,
    input wire               stg_failed_out,
    input wire               stg_fpar_out,
    input wire [  STEPS-1:0] stg_rec_det,
    input wire [STEPS*4-1:0] stg_rec_lane,
    input wire [STEPS*4-1:0] stg_rec_type,

    input wire [STEPS*LANES*16-1:0] stg_cell_chk,
    input wire [       LANES*4-1:0] stg_cell_flags,
    input wire [               9:0] stg_ctl_m0,
    input wire [               9:0] stg_ctl_p3,
    input wire                      stg_ctlpar_err_p3,
    input wire [               1:0] stg_fail_m_p0,
    input wire [              51:0] stg_sb_p1,
    input wire [               7:0] stg_ascale_m0,
    input wire                      stg_aspar_m0,
    input wire [       LANES*8-1:0] stg_bscale_m0,
    input wire [         LANES-1:0] stg_bspar_m0
);

  `include "erm_dpas_defs.vh"

  localparam integer STEP_P0 = M_LAT;
  localparam integer DEPTH = STEPS + 1;

  initial begin
    if (STEPS != M_LAT + ERM_L) $error("erm_stage: STEPS must be M_LAT + L");
    if (VARIANT == ERM_VARIANT_LP && (M_LAT != ERM_M_LAT_LP || LANE_W != 32)) begin
      $error("erm_stage: LP build needs M_LAT 2 and 32-bit lanes");
    end
  end

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Delay lines of the inputs
  logic [ERM_SB_W-1:0] sb_d[0:DEPTH];
  logic [3:0] flags_in_d[0:DEPTH];
  logic failed_in_d[0:DEPTH];
  logic [STEPS-1:0] det_d[0:DEPTH];
  logic [ERM_CTL_W-1:0] ctl_d[0:DEPTH];

  always_comb begin
    sb_d[0] = stg_sb_in;
    flags_in_d[0] = stg_flags_in;
    failed_in_d[0] = stg_failed_in;
    det_d[0] = stg_rec_det;
    ctl_d[0] = stg_ctl_m0;
  end

  always_ff @(posedge clk) begin
    for (int d = 1; d <= DEPTH; d++) begin
      sb_d[d] <= sb_d[d-1];
      flags_in_d[d] <= flags_in_d[d-1];
      failed_in_d[d] <= failed_in_d[d-1];
      det_d[d] <= det_d[d-1];
      ctl_d[d] <= ctl_d[d-1];
    end
  end

  // Skew registers
  a_sb_skew :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= ERM_L |-> stg_sb_out == $past(
      stg_sb_in, ERM_L
  ));

  a_a_skew :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= ERM_L && $past(
      stg_sb_in[ERM_SB_VALID], ERM_L
  ) |-> stg_a_out == $past(
      stg_a_in, ERM_L
  ) && stg_apar_out == $past(
      stg_apar_in, ERM_L
  ));

  // A scale skew. A byte is carried while a later stage reads it, and the DP
  // build carries none.
  for (genvar group = 0; group < ERM_SCALE_GROUPS; group++) begin : g_ascale
    localparam bit KEEP = VARIANT == ERM_VARIANT_LP &&
        group >= (STAGE + 1) / ERM_SCALE_GROUP_STAGES;

    if (KEEP) begin : g_keep
      a_ascale_skew :
      assert property (@(posedge clk) disable iff (!rst_n) warm >= ERM_L && $past(
          stg_sb_in[ERM_SB_VALID], ERM_L
      ) |-> {stg_aspar_out[group], stg_ascale_out[group*8+:8]} == $past(
          {stg_aspar_in[group], stg_ascale_in[group*8+:8]}, ERM_L
      ));
    end else begin : g_drop
      a_ascale_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          {stg_aspar_out[group], stg_ascale_out[group*8+:8]} == 9'd0);
    end
  end

  // Scales at M0, the row's group of A and the row's bank of B
  localparam integer SCALE_GROUP = STAGE / ERM_SCALE_GROUP_STAGES;

  a_ascale_m0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      {stg_aspar_m0, stg_ascale_m0} ==
          {stg_aspar_in[SCALE_GROUP], stg_ascale_in[SCALE_GROUP*8+:8]});

  a_bscale_m0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      {stg_bspar_m0, stg_bscale_m0} == (stg_sb_in[ERM_SB_BSEL] ?
          {bh_bank1_spar, bh_bank1_scale} : {bh_bank0_spar, bh_bank0_scale}));

  // The cells read the row's stochastic rounding fields from this position
  a_sb_p1 :
  assert property (@(posedge clk) disable iff (!rst_n) warm > M_LAT |-> stg_sb_p1 == sb_d[M_LAT+1]);

  a_sb_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm < ERM_L |-> !stg_sb_out[ERM_SB_VALID] && !stg_sb_out[ERM_SB_PRE_VALID]);

  // Step controls
  a_ctl_m0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_ctl_m0 == {stg_sb_in[ERM_SB_MX], stg_sb_in[ERM_SB_BSIGNED], stg_sb_in[ERM_SB_ASIGNED],
                     stg_sb_in[ERM_SB_OUTFLUSH], stg_sb_in[ERM_SB_INFLUSH],
                     stg_sb_in[ERM_SB_FMT_LSB+:4], stg_sb_in[ERM_SB_VALID]});

  a_ctl_p3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= STEPS |-> stg_ctl_p3 == ctl_d[STEPS-1]);

  a_ctlpar_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= STEPS |-> stg_ctlpar_err_p3 == ((^stg_ctl_p3) ^ (^ctl_d[STEPS-1])));

  // Reference stage-level checks
  logic [3:0] ref_btag;
  logic ref_btagpar;
  logic ref_sbpar;
  logic ref_btag_err;
  logic ref_flgpar;

  always_comb begin
    ref_btag = stg_sb_in[ERM_SB_BSEL] ? bh_bank1_tag : bh_bank0_tag;
    ref_btagpar = stg_sb_in[ERM_SB_BSEL] ? bh_bank1_tagpar : bh_bank0_tagpar;
    ref_sbpar = ^stg_sb_in;
    ref_btag_err = stg_sb_in[ERM_SB_VALID] &&
        (ref_btag != stg_sb_in[ERM_SB_SLOT_LSB+:4] || (^ref_btag) != ref_btagpar);
    ref_flgpar = sb_d[STEP_P0][ERM_SB_VALID] && ((^stg_flags_in) ^ stg_failed_in) != stg_fpar_in;
  end

  // Reference record of one step: first failing lane, first type in it
  function automatic logic [8:0] ref_record(input int step, input logic [15:0] own);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [15:0] vec;
      vec = stg_cell_chk[(step*LANES+lane)*16+:16];
      if (lane == 0) vec = vec | own;
      for (int chk = 1; chk < 16; chk++) begin
        if (vec[chk]) return {1'b1, 4'(lane), 4'(chk)};
      end
    end
    return 9'd0;
  endfunction

  logic [STEPS-1:0][8:0] ref_rec;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      logic [15:0] own;
      own = 16'd0;
      if (step == ERM_STEP_M0) begin
        own[ERM_CHK_SBPAR] = ref_sbpar;
        own[ERM_CHK_BTAG]  = ref_btag_err;
      end
      if (step == STEP_P0) own[ERM_CHK_FLGPAR] = ref_flgpar && warm >= STEP_P0;
      if (step == STEPS - 1) own[ERM_CHK_CTLPAR] = stg_ctlpar_err_p3;
      ref_rec[step] = ref_record(step, own);
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_rec
    a_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        warm >= 1 |-> {stg_rec_det[step], stg_rec_lane[step*4+:4], stg_rec_type[step*4+:4]}
            == $past(
        ref_rec[step]
    ));

    c_record :
    cover property (@(posedge clk) disable iff (!rst_n) stg_rec_det[step]);
    c_record_high_lane :
    cover property (@(posedge clk) disable iff (!rst_n)
        stg_rec_det[step] && stg_rec_lane[step*4+:4] != 4'd0);
  end

  // Failed bit reference
  logic exp_failed;

  always_comb begin
    exp_failed = failed_in_d[STEPS-M_LAT];
    for (int step = 0; step < STEPS; step++) begin
      exp_failed = exp_failed | det_d[STEPS-1-step][step];
    end
  end

  // Failed bit of the M steps beside its complement
  a_fail_m_copies :
  assert property (@(posedge clk) disable iff (!rst_n) ^stg_fail_m_p0);

  a_failed_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= DEPTH |-> stg_failed_out == exp_failed);

  // Flags
  logic [3:0] lane_flags;

  always_comb begin
    lane_flags = 4'd0;
    for (int lane = 0; lane < LANES; lane++) lane_flags = lane_flags | stg_cell_flags[lane*4+:4];
  end

  // Bubbles carry the stale lane flags as well
  a_flags_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= DEPTH |-> stg_flags_out == (flags_in_d[STEPS-M_LAT] | lane_flags));

  a_fpar_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_fpar_out == ((^stg_flags_out) ^ stg_failed_out));

  // Covers
  c_sbpar_bubble :
  cover property (@(posedge clk) disable iff (!rst_n) ref_sbpar && !stg_sb_in[ERM_SB_VALID]);
  c_btag :
  cover property (@(posedge clk) disable iff (!rst_n) ref_btag_err);
  c_flgpar :
  cover property (@(posedge clk) disable iff (!rst_n) ref_flgpar && warm >= STEP_P0);
  c_preload_bubble :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_sb_in[ERM_SB_PRE_VALID] && !stg_sb_in[ERM_SB_VALID]);
  c_failed_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_failed_out && sb_d[STEPS][ERM_SB_VALID] && !failed_in_d[STEPS-M_LAT] && warm >= STEPS);
  c_mx_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_sb_in[ERM_SB_VALID] && stg_sb_in[ERM_SB_MX]);
  c_row_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      stg_sb_in[ERM_SB_VALID] ##1 stg_sb_in[ERM_SB_VALID] && warm >= 1);

endmodule

bind erm_stage erm_stage_sva #(
    .VARIANT(VARIANT),
    .LANES  (LANES),
    .LANE_W (LANE_W),
    .A_W    (A_W),
    .M_LAT  (M_LAT),
    .STEPS  (STEPS),
    .STAGE  (STAGE)
) u_erm_stage_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .stg_sb_in        (stg_sb_in),
    .stg_a_in         (stg_a_in),
    .stg_apar_in      (stg_apar_in),
    .stg_ascale_in    (stg_ascale_in),
    .stg_aspar_in     (stg_aspar_in),
    .stg_flags_in     (stg_flags_in),
    .stg_failed_in    (stg_failed_in),
    .stg_fpar_in      (stg_fpar_in),
    .bh_bank0_tag     (bh_bank0_tag),
    .bh_bank0_tagpar  (bh_bank0_tagpar),
    .bh_bank1_tag     (bh_bank1_tag),
    .bh_bank1_tagpar  (bh_bank1_tagpar),
    .bh_bank0_scale   (bh_bank0_scale),
    .bh_bank0_spar    (bh_bank0_spar),
    .bh_bank1_scale   (bh_bank1_scale),
    .bh_bank1_spar    (bh_bank1_spar),
    .stg_sb_out       (stg_sb_out),
    .stg_a_out        (stg_a_out),
    .stg_apar_out     (stg_apar_out),
    .stg_ascale_out   (stg_ascale_out),
    .stg_aspar_out    (stg_aspar_out),
    .stg_flags_out    (stg_flags_out),
    .stg_failed_out   (stg_failed_out),
    .stg_fpar_out     (stg_fpar_out),
    .stg_rec_det      (stg_rec_det),
    .stg_rec_lane     (stg_rec_lane),
    .stg_rec_type     (stg_rec_type),
    .stg_cell_chk     (stg_cell_chk),
    .stg_cell_flags   (stg_cell_flags),
    .stg_ctl_m0       (stg_ctl_m0),
    .stg_ctl_p3       (stg_ctl_step[STEPS-1]),
    .stg_ctlpar_err_p3(stg_ctlpar_err_p3),
    .stg_fail_m_p0    (stg_fail_m_q[M_LAT]),
    .stg_sb_p1        (stg_sb_skew_q[M_LAT]),
    .stg_ascale_m0    (stg_ascale_m0),
    .stg_aspar_m0     (stg_aspar_m0),
    .stg_bscale_m0    (stg_bscale_m0),
    .stg_bspar_m0     (stg_bspar_m0)
);

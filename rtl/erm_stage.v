// One stage of the array across all lanes. The row sideband, the A beat and
// (LP) the A scales pass through four skew registers to the next stage with
// their parity untouched, while the stage selects the B bank named by the row,
// checks the sideband and bank tag, and drives the step controls and block
// scales of its cells. Every check of a step is folded into one registered
// record (lowest lane, lowest type) and into the row's failed bit.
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

    // Sideband and A beat, M0
    input wire [     51:0] stg_sb_in,
    input wire [  A_W-1:0] stg_a_in,
    input wire [A_W/8-1:0] stg_apar_in,
    // The DP build and the last stages leave scale bytes unread
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     15:0] stg_ascale_in,
    input wire [      1:0] stg_aspar_in,
    /* verilator lint_on UNUSEDSIGNAL */

    // Incoming partial, cycle P0
    input wire [  LANES*LANE_W-1:0] stg_p_in,
    input wire [LANES*LANE_W/8-1:0] stg_ppar_in,
    input wire [               3:0] stg_flags_in,
    input wire                      stg_failed_in,
    input wire                      stg_fpar_in,

    // B banks of this stage
    input wire [  LANES*LANE_W-1:0] bh_bank0_data,
    input wire [LANES*LANE_W/8-1:0] bh_bank0_par,
    input wire [               3:0] bh_bank0_tag,
    input wire                      bh_bank0_tagpar,
    input wire [  LANES*LANE_W-1:0] bh_bank1_data,
    input wire [LANES*LANE_W/8-1:0] bh_bank1_par,
    input wire [               3:0] bh_bank1_tag,
    input wire                      bh_bank1_tagpar,

    // B scales of both banks, one byte and parity bit per lane
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [LANES*8-1:0] bh_bank0_scale,
    input wire [  LANES-1:0] bh_bank0_spar,
    input wire [LANES*8-1:0] bh_bank1_scale,
    input wire [  LANES-1:0] bh_bank1_spar,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sideband, A beat and A scales to the next stage, L cycles later
    output wire [     51:0] stg_sb_out,
    output wire [  A_W-1:0] stg_a_out,
    output wire [A_W/8-1:0] stg_apar_out,
    output wire [     15:0] stg_ascale_out,
    output wire [      1:0] stg_aspar_out,

    // Registered outgoing partial
    output wire [  LANES*LANE_W-1:0] stg_p_out,
    output wire [LANES*LANE_W/8-1:0] stg_ppar_out,
    output wire [               3:0] stg_flags_out,
    output wire                      stg_failed_out,
    output wire                      stg_fpar_out,

    // Detection records per step
    output wire [  STEPS-1:0] stg_rec_det,
    output wire [STEPS*4-1:0] stg_rec_lane,
    output wire [STEPS*4-1:0] stg_rec_type
);

  `include "erm_dpas_defs.vh"

  localparam integer STEP_P0 = M_LAT;
  localparam integer STEP_P3 = STEPS - 1;
  localparam integer LANE_PW = LANE_W / 8;
  localparam integer A_SLICE_W = A_W / ERM_STAGES_MAX;
  localparam integer A_SLICE_PW = A_SLICE_W / 8;
  localparam integer CHK_ALL_W = STEPS * LANES * ERM_CHK_W;

  genvar step;
  genvar lane;
  genvar pos;

  // Sideband skew, loaded every cycle so preload marks ride bubbles
  reg [ERM_SB_W-1:0] stg_sb_skew_q[0:ERM_L-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_sb_skew_q[0] <= {ERM_SB_W{1'b0}};
    end else begin
      stg_sb_skew_q[0] <= stg_sb_in;
    end
  end

  generate
    for (pos = 1; pos < ERM_L; pos = pos + 1) begin : g_sb_skew
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_sb_skew_q[pos] <= {ERM_SB_W{1'b0}};
        end else begin
          stg_sb_skew_q[pos] <= stg_sb_skew_q[pos-1];
        end
      end
    end
  endgenerate

  assign stg_sb_out = stg_sb_skew_q[ERM_L-1];

  // A skew, each position loads only behind a valid sideband position
  reg [  ERM_L*A_W-1:0] stg_a_skew_q;
  reg [ERM_L*A_W/8-1:0] stg_apar_skew_q;

  always @(posedge clk) begin
    if (stg_sb_in[ERM_SB_VALID]) begin
      stg_a_skew_q[0+:A_W] <= stg_a_in;
      stg_apar_skew_q[0+:A_W/8] <= stg_apar_in;
    end
  end

  generate
    for (pos = 1; pos < ERM_L; pos = pos + 1) begin : g_a_skew
      always @(posedge clk) begin
        if (stg_sb_skew_q[pos-1][ERM_SB_VALID]) begin
          stg_a_skew_q[pos*A_W+:A_W] <= stg_a_skew_q[(pos-1)*A_W+:A_W];
          stg_apar_skew_q[pos*A_W/8+:A_W/8] <= stg_apar_skew_q[(pos-1)*A_W/8+:A_W/8];
        end
      end
    end
  endgenerate

  assign stg_a_out = stg_a_skew_q[(ERM_L-1)*A_W+:A_W];
  assign stg_apar_out = stg_apar_skew_q[(ERM_L-1)*A_W/8+:A_W/8];

  // A scale skew, LP only. A byte is carried only while a later stage reads
  // it (stages 3 to 6 drop byte 0, stage 7 carries none) and a dropped byte
  // leaves as zero with good parity. The parity is checked by the cells that
  // read the byte, on mx rows only.
  localparam integer SCALE_GROUP = STAGE / ERM_SCALE_GROUP_STAGES;
  localparam integer SCALE_KEEP_FIRST = (STAGE + 1) / ERM_SCALE_GROUP_STAGES;

  genvar group;

  generate
    if (VARIANT == ERM_VARIANT_LP) begin : g_ascale
      for (group = 0; group < ERM_SCALE_GROUPS; group = group + 1) begin : g_group
        if (group >= SCALE_KEEP_FIRST) begin : g_keep
          reg [ERM_L*ERM_SCALE_W-1:0] stg_ascale_skew_q;
          reg [            ERM_L-1:0] stg_aspar_skew_q;

          always @(posedge clk) begin
            if (stg_sb_in[ERM_SB_VALID]) begin
              stg_ascale_skew_q[0+:ERM_SCALE_W] <= stg_ascale_in[group*ERM_SCALE_W+:ERM_SCALE_W];
              stg_aspar_skew_q[0] <= stg_aspar_in[group];
            end
          end

          for (pos = 1; pos < ERM_L; pos = pos + 1) begin : g_skew
            always @(posedge clk) begin
              if (stg_sb_skew_q[pos-1][ERM_SB_VALID]) begin
                stg_ascale_skew_q[pos*ERM_SCALE_W+:ERM_SCALE_W] <=
                    stg_ascale_skew_q[(pos-1)*ERM_SCALE_W+:ERM_SCALE_W];
                stg_aspar_skew_q[pos] <= stg_aspar_skew_q[pos-1];
              end
            end
          end

          assign stg_ascale_out[group*ERM_SCALE_W+:ERM_SCALE_W] =
              stg_ascale_skew_q[(ERM_L-1)*ERM_SCALE_W+:ERM_SCALE_W];
          assign stg_aspar_out[group] = stg_aspar_skew_q[ERM_L-1];
        end else begin : g_drop
          assign stg_ascale_out[group*ERM_SCALE_W+:ERM_SCALE_W] = {ERM_SCALE_W{1'b0}};
          assign stg_aspar_out[group] = 1'b0;
        end
      end
    end else begin : g_no_ascale
      assign stg_ascale_out = {2 * ERM_SCALE_W{1'b0}};
      assign stg_aspar_out  = 2'b00;
    end
  endgenerate

  // M0 sideband fields and checks
  wire stg_valid_m0 = stg_sb_in[ERM_SB_VALID];
  wire [ERM_SLOT_W-1:0] stg_slot_m0 = stg_sb_in[ERM_SB_SLOT_LSB+:ERM_SLOT_W];
  wire stg_bsel_m0 = stg_sb_in[ERM_SB_BSEL];
  wire stg_sbpar_err_m0 = ^stg_sb_in;

  // Bank select
  wire [LANES*LANE_W-1:0] stg_b_m0 = stg_bsel_m0 ? bh_bank1_data : bh_bank0_data;
  wire [LANES*LANE_PW-1:0] stg_bpar_m0 = stg_bsel_m0 ? bh_bank1_par : bh_bank0_par;
  wire [ERM_SLOT_W-1:0] stg_btag_m0 = stg_bsel_m0 ? bh_bank1_tag : bh_bank0_tag;
  wire stg_btagpar_m0 = stg_bsel_m0 ? bh_bank1_tagpar : bh_bank0_tagpar;
  wire stg_btag_err_m0 = stg_valid_m0 &
      ((stg_btag_m0 != stg_slot_m0) | (^{stg_btag_m0, stg_btagpar_m0}));

  // This stage's A slice
  wire [A_SLICE_W-1:0] stg_a_m0 = stg_a_in[STAGE*A_SLICE_W+:A_SLICE_W];
  wire [A_SLICE_PW-1:0] stg_apar_m0 = stg_apar_in[STAGE*A_SLICE_PW+:A_SLICE_PW];

  // Scales of this stage's block, B from the row's bank. The DP cells take
  // none.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERM_SCALE_W-1:0] stg_ascale_m0 = stg_ascale_in[SCALE_GROUP*ERM_SCALE_W+:ERM_SCALE_W];
  wire stg_aspar_m0 = stg_aspar_in[SCALE_GROUP];
  wire [LANES*ERM_SCALE_W-1:0] stg_bscale_m0 = stg_bsel_m0 ? bh_bank1_scale : bh_bank0_scale;
  wire [LANES-1:0] stg_bspar_m0 = stg_bsel_m0 ? bh_bank1_spar : bh_bank0_spar;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step controls, M0 to P3, with parity carried from M0
  wire [ERM_CTL_W-1:0] stg_ctl_m0;
  assign stg_ctl_m0[ERM_CTL_VALID] = stg_valid_m0;
  assign stg_ctl_m0[ERM_CTL_FMT_LSB+:4] = stg_sb_in[ERM_SB_FMT_LSB+:4];
  assign stg_ctl_m0[ERM_CTL_INFLUSH] = stg_sb_in[ERM_SB_INFLUSH];
  assign stg_ctl_m0[ERM_CTL_OUTFLUSH] = stg_sb_in[ERM_SB_OUTFLUSH];
  assign stg_ctl_m0[ERM_CTL_ASIGNED] = stg_sb_in[ERM_SB_ASIGNED];
  assign stg_ctl_m0[ERM_CTL_BSIGNED] = stg_sb_in[ERM_SB_BSIGNED];
  assign stg_ctl_m0[ERM_CTL_MX] = stg_sb_in[ERM_SB_MX];

  reg  [ERM_CTL_W-1:0] stg_ctl_q   [1:STEPS-1];
  reg                  stg_ctlpar_q[1:STEPS-1];
  wire [ERM_CTL_W-1:0] stg_ctl_step[0:STEPS-1];

  assign stg_ctl_step[0] = stg_ctl_m0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_ctl_q[1] <= {ERM_CTL_W{1'b0}};
      stg_ctlpar_q[1] <= 1'b0;
    end else begin
      stg_ctl_q[1] <= stg_ctl_m0;
      stg_ctlpar_q[1] <= ^stg_ctl_m0;
    end
  end

  generate
    for (step = 2; step < STEPS; step = step + 1) begin : g_ctl_pipe
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_ctl_q[step] <= {ERM_CTL_W{1'b0}};
          stg_ctlpar_q[step] <= 1'b0;
        end else begin
          stg_ctl_q[step] <= stg_ctl_q[step-1];
          stg_ctlpar_q[step] <= stg_ctlpar_q[step-1];
        end
      end
    end

    for (step = 1; step < STEPS; step = step + 1) begin : g_ctl_step
      assign stg_ctl_step[step] = stg_ctl_q[step];
    end
  endgenerate

  // Control parity is checked at P3 in every cycle, not only under valid, so
  // that a flipped valid bit cannot hide its own row.
  wire stg_ctlpar_err_p3 = ^{stg_ctl_q[STEP_P3], stg_ctlpar_q[STEP_P3]};

  wire stg_valid_p0 = stg_ctl_step[STEP_P0][ERM_CTL_VALID];
  wire stg_flgpar_err_p0 = stg_valid_p0 & (^{stg_flags_in, stg_failed_in, stg_fpar_in});

  // Stage-level checks, reported as lane 0
  reg [ERM_CHK_W-1:0] stg_own_chk[0:STEPS-1];

  integer own_step;
  always @* begin
    for (own_step = 0; own_step < STEPS; own_step = own_step + 1) begin
      stg_own_chk[own_step] = {ERM_CHK_W{1'b0}};
    end
    stg_own_chk[ERM_STEP_M0][ERM_CHK_SBPAR] = stg_sbpar_err_m0;
    stg_own_chk[ERM_STEP_M0][ERM_CHK_BTAG] = stg_btag_err_m0;
    stg_own_chk[STEP_P0][ERM_CHK_FLGPAR] = stg_flgpar_err_p0;
    stg_own_chk[STEP_P3][ERM_CHK_CTLPAR] = stg_ctlpar_err_p3;
  end

  // Lanes
  wire [       CHK_ALL_W-1:0] stg_cell_chk;
  wire [LANES*ERM_FLAG_W-1:0] stg_cell_flags;

  generate
    if (VARIANT == ERM_VARIANT_LP) begin : g_lp
      // Stochastic rounding fields of the row in P1. The stage and lane go in
      // as tied ports rather than parameters, so one cell netlist serves
      // every position.
      localparam [2:0] SR_STAGE = STAGE[2:0];

      wire [ERM_SB_W-1:0] stg_sb_p1 = stg_sb_skew_q[M_LAT];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        erm_cell_lp u_cell (
            .clk           (clk),
            .rst_n         (rst_n),
            .cell_stage    (SR_STAGE),
            .cell_lane     (lane[ERM_LANE_IDX_W-1:0]),
            .cell_ctl_m0   (stg_ctl_step[ERM_STEP_M0]),
            .cell_ctl_m1   (stg_ctl_step[ERM_STEP_M1]),
            .cell_ctl_p0   (stg_ctl_step[ERM_STEP_P0]),
            .cell_ctl_p1   (stg_ctl_step[ERM_STEP_P1]),
            .cell_ctl_p2   (stg_ctl_step[ERM_STEP_P2]),
            .cell_ctl_p3   (stg_ctl_step[ERM_STEP_P3]),
            .cell_a_m0     (stg_a_m0),
            .cell_apar_m0  (stg_apar_m0),
            .cell_b_m0     (stg_b_m0[lane*LANE_W+:LANE_W]),
            .cell_bpar_m0  (stg_bpar_m0[lane*LANE_PW+:LANE_PW]),
            .cell_c_p0     (stg_p_in[lane*LANE_W+:LANE_W]),
            .cell_cpar_p0  (stg_ppar_in[lane*LANE_PW+:LANE_PW]),
            .cell_ascale_m0(stg_ascale_m0),
            .cell_aspar_m0 (stg_aspar_m0),
            .cell_bscale_m0(stg_bscale_m0[lane*ERM_SCALE_W+:ERM_SCALE_W]),
            .cell_bspar_m0 (stg_bspar_m0[lane]),
            .cell_sr_p1    (stg_sb_p1[ERM_SB_SR]),
            .cell_seed_p1  (stg_sb_p1[ERM_SB_SEED_LSB+:ERM_SR_W]),
            .cell_row_p1   (stg_sb_p1[ERM_SB_ROW_LSB+:ERM_ROW_W]),
            .cell_r_out    (stg_p_out[lane*LANE_W+:LANE_W]),
            .cell_rpar_out (stg_ppar_out[lane*LANE_PW+:LANE_PW]),
            .cell_flags_out(stg_cell_flags[lane*ERM_FLAG_W+:ERM_FLAG_W]),
            .cell_chk_m0   (stg_cell_chk[(ERM_STEP_M0*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_m1   (stg_cell_chk[(ERM_STEP_M1*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p0   (stg_cell_chk[(ERM_STEP_P0*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p1   (stg_cell_chk[(ERM_STEP_P1*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p2   (stg_cell_chk[(ERM_STEP_P2*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p3   (stg_cell_chk[(ERM_STEP_P3*LANES+lane)*ERM_CHK_W+:ERM_CHK_W])
        );
      end
    end else begin : g_dp
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        erm_cell_dp u_cell (
            .clk           (clk),
            .rst_n         (rst_n),
            .cell_ctl_m0   (stg_ctl_step[0]),
            .cell_ctl_m1   (stg_ctl_step[1]),
            .cell_ctl_m2   (stg_ctl_step[2]),
            .cell_ctl_p0   (stg_ctl_step[STEP_P0]),
            .cell_ctl_p1   (stg_ctl_step[STEP_P0+1]),
            .cell_ctl_p2   (stg_ctl_step[STEP_P0+2]),
            .cell_ctl_p3   (stg_ctl_step[STEP_P3]),
            .cell_a_m0     (stg_a_m0),
            .cell_apar_m0  (stg_apar_m0),
            .cell_b_m0     (stg_b_m0[lane*LANE_W+:LANE_W]),
            .cell_bpar_m0  (stg_bpar_m0[lane*LANE_PW+:LANE_PW]),
            .cell_c_p0     (stg_p_in[lane*LANE_W+:LANE_W]),
            .cell_cpar_p0  (stg_ppar_in[lane*LANE_PW+:LANE_PW]),
            .cell_r_out    (stg_p_out[lane*LANE_W+:LANE_W]),
            .cell_rpar_out (stg_ppar_out[lane*LANE_PW+:LANE_PW]),
            .cell_flags_out(stg_cell_flags[lane*ERM_FLAG_W+:ERM_FLAG_W]),
            .cell_chk_m0   (stg_cell_chk[(0*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_m1   (stg_cell_chk[(1*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_m2   (stg_cell_chk[(2*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p0   (stg_cell_chk[(STEP_P0*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p1   (stg_cell_chk[((STEP_P0+1)*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p2   (stg_cell_chk[((STEP_P0+2)*LANES+lane)*ERM_CHK_W+:ERM_CHK_W]),
            .cell_chk_p3   (stg_cell_chk[(STEP_P3*LANES+lane)*ERM_CHK_W+:ERM_CHK_W])
        );
      end
    end
  endgenerate

  // Lowest set bit of a check vector, as a log-depth tree of halves. Bit 0
  // stands for no check and is cleared by the caller. The top bit of each half
  // is implied when the others are clear, so lint is told it goes unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ERM_CHK_TYPE_W-1:0] lowest_type;
    input [ERM_CHK_W-1:0] checks;
    reg [7:0] half8;
    reg [3:0] half4;
    reg       half1;
    begin
      lowest_type[3] = ~|checks[7:0];
      half8 = lowest_type[3] ? checks[15:8] : checks[7:0];
      lowest_type[2] = ~|half8[3:0];
      half4 = lowest_type[2] ? half8[7:4] : half8[3:0];
      lowest_type[1] = ~|half4[1:0];
      half1 = lowest_type[1] ? half4[2] : half4[0];
      lowest_type[0] = ~half1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane tree size
  localparam integer LANE_LEAVES = (LANES <= 1) ? 1 : (LANES <= 2) ? 2 : (LANES <= 4) ? 4 :
      (LANES <= 8) ? 8 : 16;
  localparam integer LANE_NODES = 2 * LANE_LEAVES - 1;

  localparam [ERM_CHK_W-1:0] CHK_MASK = {{(ERM_CHK_W - 1) {1'b1}}, 1'b0};

  // Records and per-step detection
  wire [STEPS-1:0] stg_det;
  reg [STEPS-1:0] stg_rec_det_q;
  reg [STEPS*ERM_LANE_IDX_W-1:0] stg_rec_lane_q;
  reg [STEPS*ERM_CHK_TYPE_W-1:0] stg_rec_type_q;

  genvar node;

  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_rec
      // Heap-ordered tree, node n has children 2n+1 (lower lanes) and 2n+2
      wire [LANE_NODES-1:0] stg_node_fail;
      wire [ERM_LANE_IDX_W-1:0] stg_node_lane[0:LANE_NODES-1];
      wire [ERM_CHK_TYPE_W-1:0] stg_node_type[0:LANE_NODES-1];

      for (lane = 0; lane < LANE_LEAVES; lane = lane + 1) begin : g_leaf
        wire [ERM_CHK_W-1:0] stg_lane_chk;
        if (lane == 0) begin : g_own
          assign stg_lane_chk = CHK_MASK &
              (stg_cell_chk[(step*LANES+lane)*ERM_CHK_W+:ERM_CHK_W] | stg_own_chk[step]);
        end else if (lane < LANES) begin : g_cell
          assign stg_lane_chk = CHK_MASK & stg_cell_chk[(step*LANES+lane)*ERM_CHK_W+:ERM_CHK_W];
        end else begin : g_pad
          assign stg_lane_chk = {ERM_CHK_W{1'b0}};
        end
        assign stg_node_fail[LANE_LEAVES-1+lane] = |stg_lane_chk;
        assign stg_node_lane[LANE_LEAVES-1+lane] = lane[ERM_LANE_IDX_W-1:0];
        assign stg_node_type[LANE_LEAVES-1+lane] = lowest_type(stg_lane_chk);
      end

      for (node = 0; node < LANE_LEAVES - 1; node = node + 1) begin : g_node
        wire stg_take_low = stg_node_fail[2*node+1];
        assign stg_node_fail[node] = stg_node_fail[2*node+1] | stg_node_fail[2*node+2];
        assign stg_node_lane[node] = stg_take_low ? stg_node_lane[2*node+1] : stg_node_lane[2*node+2];
        assign stg_node_type[node] = stg_take_low ? stg_node_type[2*node+1] : stg_node_type[2*node+2];
      end

      assign stg_det[step] = stg_node_fail[0];

      // Lane and type read zero without a detection
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_rec_det_q[step] <= 1'b0;
          stg_rec_lane_q[step*ERM_LANE_IDX_W+:ERM_LANE_IDX_W] <= {ERM_LANE_IDX_W{1'b0}};
          stg_rec_type_q[step*ERM_CHK_TYPE_W+:ERM_CHK_TYPE_W] <= {ERM_CHK_TYPE_W{1'b0}};
        end else begin
          stg_rec_det_q[step] <= stg_node_fail[0];
          stg_rec_lane_q[step*ERM_LANE_IDX_W+:ERM_LANE_IDX_W] <=
              stg_node_fail[0] ? stg_node_lane[0] : {ERM_LANE_IDX_W{1'b0}};
          stg_rec_type_q[step*ERM_CHK_TYPE_W+:ERM_CHK_TYPE_W] <=
              stg_node_fail[0] ? stg_node_type[0] : {ERM_CHK_TYPE_W{1'b0}};
        end
      end
    end
  endgenerate

  assign stg_rec_det  = stg_rec_det_q;
  assign stg_rec_lane = stg_rec_lane_q;
  assign stg_rec_type = stg_rec_type_q;

  // Failed bit of the M steps, joined with the incoming partial at P0. Each
  // step holds it twice, as failed and as its complement (pass). The row's
  // failed bit comes from one copy and the flags parity from the other, so a
  // flip in either reaches the next flags parity check as a record. A failed
  // bit set without a record would make the drain drop the row with nobody to
  // restart it, and the block would hang.
  localparam integer FAIL_M_FAIL = 0;
  localparam integer FAIL_M_PASS = 1;
  localparam [1:0] FAIL_M_CLEAR = 2'b10;

  reg [1:0] stg_fail_m_q[1:STEP_P0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_fail_m_q[1] <= FAIL_M_CLEAR;
    end else begin
      stg_fail_m_q[1] <= {~stg_det[ERM_STEP_M0], stg_det[ERM_STEP_M0]};
    end
  end

  generate
    for (step = 2; step <= STEP_P0; step = step + 1) begin : g_fail_m
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_fail_m_q[step] <= FAIL_M_CLEAR;
        end else begin
          stg_fail_m_q[step] <= {
            stg_fail_m_q[step-1][FAIL_M_PASS] & ~stg_det[step-1],
            stg_fail_m_q[step-1][FAIL_M_FAIL] | stg_det[step-1]
          };
        end
      end
    end
  endgenerate

  // Flags and failed from P0 to the output, with their own parity. The parity
  // is regenerated once at P0 from the checked input and then only updated
  // when failed rises, so a flip in any of these flops reaches the next
  // stage's flags parity check. They are reset so that bubbles carry good
  // parity as well.
  reg [ERM_FLAG_W-1:0] stg_pflags_q[STEP_P0+1:STEPS];
  reg stg_pfailed_q[STEP_P0+1:STEPS];
  reg stg_pfpar_q[STEP_P0+1:STEPS];

  wire stg_failed_p0 = stg_failed_in | stg_fail_m_q[STEP_P0][FAIL_M_FAIL] | stg_det[STEP_P0];
  wire stg_failed_par_p0 = stg_failed_in | ~stg_fail_m_q[STEP_P0][FAIL_M_PASS] | stg_det[STEP_P0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_pflags_q[STEP_P0+1]  <= {ERM_FLAG_W{1'b0}};
      stg_pfailed_q[STEP_P0+1] <= 1'b0;
      stg_pfpar_q[STEP_P0+1]   <= 1'b0;
    end else begin
      stg_pflags_q[STEP_P0+1]  <= stg_flags_in;
      stg_pfailed_q[STEP_P0+1] <= stg_failed_p0;
      stg_pfpar_q[STEP_P0+1]   <= ^{stg_flags_in, stg_failed_par_p0};
    end
  end

  generate
    for (step = STEP_P0 + 2; step <= STEPS; step = step + 1) begin : g_pflags
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stg_pflags_q[step]  <= {ERM_FLAG_W{1'b0}};
          stg_pfailed_q[step] <= 1'b0;
          stg_pfpar_q[step]   <= 1'b0;
        end else begin
          stg_pflags_q[step]  <= stg_pflags_q[step-1];
          stg_pfailed_q[step] <= stg_pfailed_q[step-1] | stg_det[step-1];
          stg_pfpar_q[step]   <= stg_pfpar_q[step-1] ^ (stg_det[step-1] & ~stg_pfailed_q[step-1]);
        end
      end
    end
  endgenerate

  // Lane flags
  reg [ERM_FLAG_W-1:0] stg_lane_flags;

  integer flag_lane;
  always @* begin
    stg_lane_flags = {ERM_FLAG_W{1'b0}};
    for (flag_lane = 0; flag_lane < LANES; flag_lane = flag_lane + 1) begin
      stg_lane_flags = stg_lane_flags | stg_cell_flags[flag_lane*ERM_FLAG_W+:ERM_FLAG_W];
    end
  end

  // The lane flags join every row without a valid gate. A bubble takes the
  // stale flags of the cell registers, which no check and no beat reads, and
  // a flip in a gate flop would drop a row's flags with no check to see it.
  wire [ERM_FLAG_W-1:0] stg_new_flags = stg_lane_flags & ~stg_pflags_q[STEPS];

  assign stg_flags_out  = stg_pflags_q[STEPS] | stg_new_flags;
  assign stg_failed_out = stg_pfailed_q[STEPS];
  assign stg_fpar_out   = stg_pfpar_q[STEPS] ^ (^stg_new_flags);

endmodule

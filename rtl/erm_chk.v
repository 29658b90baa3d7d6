// Checker: issue history and restart or poison decisions. Every issued row
// copy enters a shift register, so a detection record from stage s step j or
// from the drain names its row by a fixed tap without trusting anything the
// row carried. In each cycle we restart at the oldest failing live row whose
// slot has not been replayed yet, kill it and everything younger, and poison
// every failing row older than it.
module erm_chk #(
    parameter integer VARIANT = 0,
    parameter integer STAGES  = 8,
    parameter integer STEPS   = 6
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
    input wire [ 3:0] seq_alloc_slot,
    input wire [79:0] seq_slot_tags,

    // Stage records, stage s step j at index s * STEPS + j
    input wire [  STAGES*STEPS-1:0] stg_rec_det,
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

    // Drain timeout
    input wire       drn_hol_err,
    input wire [3:0] drn_hol_slot,
    input wire [2:0] drn_hol_row,

    // Control state parity error
    input wire ctl_state_err,

    // Next row to issue
    input wire       seq_next_valid,
    input wire [3:0] seq_next_slot,
    input wire [2:0] seq_next_row,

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
    output wire       chk_harr_poison,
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
    output wire [4:0] chk_log_type,
    output wire       chk_log_multi,
    output wire       chk_uncorr_evt,
    output wire       chk_state_fix
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NSLOT = ERM_SLOTS;
  localparam integer SW = ERM_SLOT_W;
  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;

  // History taps
  localparam integer TAP_ARR = ERM_RD_LAT + ERM_L * (STAGES - 1) + M_LAT + ERM_L;
  localparam integer TAP_DRN = TAP_ARR + 1;
  localparam integer TAP_ACC = TAP_ARR + 2;
  localparam integer TAP_REC = ERM_RD_LAT + 1;
  localparam integer NTAP = TAP_ACC + 1;

  // History entry
  localparam integer HE_VALID = 0;
  localparam integer HE_SLOT_LSB = 1;
  localparam integer HE_ROW_LSB = HE_SLOT_LSB + SW;
  localparam integer HE_ISN_LSB = HE_ROW_LSB + ERM_ROW_W;
  localparam integer HE_LIVE = HE_ISN_LSB + ERM_ISN_W;
  localparam integer HE_POISON = HE_LIVE + 1;
  localparam integer HE_PAR = HE_POISON + 1;
  localparam integer HE_W = HE_PAR + 1;

  localparam integer SLOT_SPACE = 1 << SW;

  localparam integer LTW = ERM_LOG_TYPE_W;

  // Triplicated control state, voted values under the usual register names
  wire chk_hist_pend_q;
  wire chk_pend_hol_q;
  wire chk_rs_valid_q;
  wire [SW-1:0] chk_rs_slot_q;
  wire [ERM_ROW_W-1:0] chk_rs_row_q;
  wire chk_rs_poison_q;
  wire [NSLOT-1:0] chk_rp_q;
  wire chk_log_valid_q;
  wire [ERM_TAG_W-1:0] chk_log_tag_q;
  wire [SW-1:0] chk_log_slot_q;
  wire [ERM_ROW_W-1:0] chk_log_row_q;
  wire [ERM_STAGE_IDX_W-1:0] chk_log_stage_q;
  wire [ERM_LANE_IDX_W-1:0] chk_log_lane_q;
  wire [LTW-1:0] chk_log_type_q;
  wire chk_log_multi_q;
  wire chk_uncorr_q;

  localparam integer CTL_W = 4 + SW + ERM_ROW_W + NSLOT + 1 + ERM_TAG_W + SW + ERM_ROW_W +
      ERM_STAGE_IDX_W + ERM_LANE_IDX_W + LTW + 2;

  reg [CTL_W-1:0] chk_ctl_a_q;
  reg [CTL_W-1:0] chk_ctl_b_q;
  reg [CTL_W-1:0] chk_ctl_c_q;

  wire [CTL_W-1:0] chk_ctl_q = (chk_ctl_a_q & chk_ctl_b_q) | (chk_ctl_a_q & chk_ctl_c_q) | (chk_ctl_b_q & chk_ctl_c_q);
  wire chk_ctl_err = |((chk_ctl_a_q ^ chk_ctl_b_q) | (chk_ctl_a_q ^ chk_ctl_c_q));

  assign {
    chk_hist_pend_q,
    chk_pend_hol_q,
    chk_rs_valid_q,
    chk_rs_slot_q,
    chk_rs_row_q,
    chk_rs_poison_q,
    chk_rp_q,
    chk_log_valid_q,
    chk_log_tag_q,
    chk_log_slot_q,
    chk_log_row_q,
    chk_log_stage_q,
    chk_log_lane_q,
    chk_log_type_q,
    chk_log_multi_q,
    chk_uncorr_q
  } = chk_ctl_q;

  // Out of range slot numbers read as replayed, so they can only poison
  wire [SLOT_SPACE-1:0] chk_rp_lookup = {{(SLOT_SPACE - NSLOT) {1'b1}}, chk_rp_q};

  wire [ ERM_TAG_W-1:0] chk_slot_tag                                              [0:SLOT_SPACE-1];

  genvar gt;
  generate
    for (gt = 0; gt < SLOT_SPACE; gt = gt + 1) begin : g_tag
      if (gt < NSLOT) begin : g_used
        assign chk_slot_tag[gt] = seq_slot_tags[gt*ERM_TAG_W+:ERM_TAG_W];
      end else begin : g_spare
        assign chk_slot_tag[gt] = {ERM_TAG_W{1'b0}};
      end
    end
  endgenerate

  // Issue history, tap 0 is the row at the sequencer's issue outputs. The row
  // presented in the cycle of a registered restart, or in the cycle after a
  // history error, was already on its way, so it enters dead.
  reg [HE_W-1:0] chk_hist_q[1:TAP_ACC];
  wire [HE_W-1:0] chk_hist[0:TAP_ACC];
  wire [HE_W-1:0] chk_h0_raw;

  assign chk_h0_raw[HE_VALID] = seq_iss_valid;
  assign chk_h0_raw[HE_SLOT_LSB+:SW] = seq_iss_valid ? seq_iss_slot : {SW{1'b0}};
  assign chk_h0_raw[HE_ROW_LSB+:ERM_ROW_W] = seq_iss_valid ? seq_iss_row : {ERM_ROW_W{1'b0}};
  assign chk_h0_raw[HE_ISN_LSB+:ERM_ISN_W] = seq_iss_valid ? seq_iss_isn : {ERM_ISN_W{1'b0}};
  assign chk_h0_raw[HE_LIVE] = seq_iss_valid && !chk_rs_valid_q && !chk_hist_pend_q;
  assign chk_h0_raw[HE_POISON] = seq_iss_valid && seq_iss_poison;
  assign chk_h0_raw[HE_PAR] = 1'b0;
  assign chk_hist[0] = {^chk_h0_raw, chk_h0_raw[HE_PAR-1:0]};

  genvar gd;
  generate
    for (gd = 1; gd <= TAP_ACC; gd = gd + 1) begin : g_hist
      assign chk_hist[gd] = chk_hist_q[gd];
    end
  endgenerate

  // Records folded onto their taps, the lowest stage and step names a tap
  reg [NTAP-1:0] chk_tap_det;
  reg [ERM_STAGE_IDX_W-1:0] chk_tap_stage[0:NTAP-1];
  reg [ERM_LANE_IDX_W-1:0] chk_tap_lane[0:NTAP-1];
  reg [ERM_CHK_TYPE_W-1:0] chk_tap_type[0:NTAP-1];
  integer rec_s;
  integer rec_j;
  integer rec_t;

  always @* begin
    for (rec_t = 0; rec_t < NTAP; rec_t = rec_t + 1) begin
      chk_tap_det[rec_t]   = 1'b0;
      chk_tap_stage[rec_t] = {ERM_STAGE_IDX_W{1'b0}};
      chk_tap_lane[rec_t]  = {ERM_LANE_IDX_W{1'b0}};
      chk_tap_type[rec_t]  = {ERM_CHK_TYPE_W{1'b0}};
    end
    for (rec_s = STAGES - 1; rec_s >= 0; rec_s = rec_s - 1) begin
      for (rec_j = STEPS - 1; rec_j >= 0; rec_j = rec_j - 1) begin
        if (stg_rec_det[rec_s*STEPS+rec_j]) begin
          rec_t = TAP_REC + ERM_L * rec_s + rec_j;
          chk_tap_det[rec_t] = 1'b1;
          chk_tap_stage[rec_t] = rec_s[ERM_STAGE_IDX_W-1:0];
          chk_tap_lane[rec_t] = stg_rec_lane[(rec_s*STEPS+rec_j)*ERM_LANE_IDX_W+:ERM_LANE_IDX_W];
          chk_tap_type[rec_t] = stg_rec_type[(rec_s*STEPS+rec_j)*ERM_CHK_TYPE_W+:ERM_CHK_TYPE_W];
        end
      end
    end
    chk_tap_det[TAP_DRN]   = drn_rec_det;
    chk_tap_stage[TAP_DRN] = ERM_LOG_STAGE_DRAIN;
    chk_tap_lane[TAP_DRN]  = {ERM_LANE_IDX_W{1'b0}};
    chk_tap_type[TAP_DRN]  = drn_rec_type;
  end

  // Per tap state
  wire [NTAP-1:0] chk_tap_bad;
  wire [NTAP-1:0] chk_tap_fail;
  wire [NTAP-1:0] chk_tap_restartable;
  wire [SW-1:0] chk_tap_slot[0:NTAP-1];
  wire [ERM_ROW_W-1:0] chk_tap_row[0:NTAP-1];

  generate
    for (gd = 0; gd < NTAP; gd = gd + 1) begin : g_tap
      wire [HE_W-1:0] chk_ent = chk_hist[gd];
      assign chk_tap_bad[gd] = ^chk_ent;
      assign chk_tap_slot[gd] = chk_ent[HE_SLOT_LSB+:SW];
      assign chk_tap_row[gd] = chk_ent[HE_ROW_LSB+:ERM_ROW_W];
      // A row already poisoned leaves poisoned, so its detections need no action
      assign chk_tap_fail[gd] = chk_tap_det[gd] && chk_ent[HE_VALID] && chk_ent[HE_LIVE] && !chk_ent[HE_POISON];
      assign chk_tap_restartable[gd] = chk_tap_fail[gd] && !chk_rp_lookup[chk_ent[HE_SLOT_LSB+:SW]];
    end
  endgenerate

  // A flip anywhere in the stored history hides which row is which
  wire chk_hist_err = |chk_tap_bad[TAP_ACC:1];

  // Oldest restartable row, and every failing row older than it is poisoned.
  // The oldest poisoned row, when there is one, is the oldest failing row, so
  // the log pick does not wait for the replayed lookup. Both picks are
  // one-hot over the taps and read out through AND-OR trees.
  wire [NTAP-1:0] chk_rs_above;
  wire [NTAP-1:0] chk_pois_mask;
  wire [NTAP-1:0] chk_cand_hot;
  wire [NTAP-1:0] chk_pois_hot;

  generate
    for (gd = 0; gd < NTAP; gd = gd + 1) begin : g_pick
      assign chk_rs_above[gd]  = |chk_tap_restartable[NTAP-1:gd];
      assign chk_pois_mask[gd] = chk_tap_fail[gd] && !chk_rs_above[gd];
      if (gd == NTAP - 1) begin : g_top
        assign chk_cand_hot[gd] = chk_tap_restartable[gd];
        assign chk_pois_hot[gd] = chk_tap_fail[gd];
      end else begin : g_lower
        assign chk_cand_hot[gd] = chk_tap_restartable[gd] && !chk_rs_above[gd+1];
        assign chk_pois_hot[gd] = chk_tap_fail[gd] && !(|chk_tap_fail[NTAP-1:gd+1]);
      end
    end
  endgenerate

  wire chk_rs_any = chk_rs_above[0];
  wire chk_pois_any = |(chk_pois_hot & ~chk_tap_restartable);

  reg [SW-1:0] chk_cand_slot;
  reg [ERM_ROW_W-1:0] chk_cand_row;
  reg [SW-1:0] chk_pois_slot;
  reg [ERM_ROW_W-1:0] chk_pois_row;
  reg [ERM_STAGE_IDX_W-1:0] chk_pois_stage;
  reg [ERM_LANE_IDX_W-1:0] chk_pois_lane;
  reg [ERM_CHK_TYPE_W-1:0] chk_pois_type;
  integer sel_t;

  always @* begin
    chk_cand_slot  = {SW{1'b0}};
    chk_cand_row   = {ERM_ROW_W{1'b0}};
    chk_pois_slot  = {SW{1'b0}};
    chk_pois_row   = {ERM_ROW_W{1'b0}};
    chk_pois_stage = {ERM_STAGE_IDX_W{1'b0}};
    chk_pois_lane  = {ERM_LANE_IDX_W{1'b0}};
    chk_pois_type  = {ERM_CHK_TYPE_W{1'b0}};
    for (sel_t = 0; sel_t < NTAP; sel_t = sel_t + 1) begin
      chk_cand_slot = chk_cand_slot | ({SW{chk_cand_hot[sel_t]}} & chk_tap_slot[sel_t]);
      chk_cand_row = chk_cand_row | ({ERM_ROW_W{chk_cand_hot[sel_t]}} & chk_tap_row[sel_t]);
      chk_pois_slot = chk_pois_slot | ({SW{chk_pois_hot[sel_t]}} & chk_tap_slot[sel_t]);
      chk_pois_row = chk_pois_row | ({ERM_ROW_W{chk_pois_hot[sel_t]}} & chk_tap_row[sel_t]);
      chk_pois_stage = chk_pois_stage | ({ERM_STAGE_IDX_W{chk_pois_hot[sel_t]}} & chk_tap_stage[sel_t]);
      chk_pois_lane = chk_pois_lane | ({ERM_LANE_IDX_W{chk_pois_hot[sel_t]}} & chk_tap_lane[sel_t]);
      chk_pois_type = chk_pois_type | ({ERM_CHK_TYPE_W{chk_pois_hot[sel_t]}} & chk_tap_type[sel_t]);
    end
  end

  // A history parity error overrides the record decisions. When the drain
  // waits for the very row the sequencer will issue next, no live row copy is
  // in flight, so we only clear the history and keep the slot's replay.
  // Otherwise the restart is registered one cycle later, because the drain
  // may accept its expected row in the cycle of the error, and the restart
  // must name the row after it.
  wire chk_hist_idle = seq_next_valid && !chk_rs_valid_q && !chk_hist_pend_q &&
      seq_next_slot == drn_exp_slot && seq_next_row == drn_exp_row;

  // A drain timeout is handled like a history error, except for its log. The
  // drain has already moved past the row it gave up, and every row after it
  // is restarted in order.
  wire chk_hist_kill = chk_hist_err || drn_hol_err;
  wire chk_hist_pend_d = chk_hist_kill && !chk_hist_idle && !chk_hist_pend_q;
  wire chk_pend_hol_d = chk_hist_pend_d && !chk_hist_err;
  wire chk_rec_restart = chk_rs_any && !chk_hist_kill && !chk_hist_pend_q;
  wire chk_rec_poison = chk_pois_any && !chk_hist_kill;
  wire chk_hist_restart_poison = chk_rp_lookup[drn_exp_slot];

  // The drain may have accepted its last issued row in the cycle of the error.
  // When the row it waits for now is the sequencer's next one, nothing was in
  // flight, and we skip the restart so that the slot keeps its replay.
  wire chk_pend_idle = chk_hist_pend_q && seq_next_valid && !chk_rs_valid_q &&
      seq_next_slot == drn_exp_slot && seq_next_row == drn_exp_row;
  wire chk_pend_restart = chk_hist_pend_q && !chk_pend_idle;
  wire chk_restart_go = chk_rec_restart || chk_pend_restart;
  wire [SW-1:0] chk_restart_at_slot = chk_hist_pend_q ? drn_exp_slot : chk_cand_slot;
  wire [ERM_ROW_W-1:0] chk_restart_at_row = chk_hist_pend_q ? drn_exp_row : chk_cand_row;

  // History shift with kill and poison, parity bits are toggled
  integer sh_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        chk_hist_q[sh_t] <= {HE_W{1'b0}};
      end
    end else if (chk_hist_kill) begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        chk_hist_q[sh_t] <= {HE_W{1'b0}};
      end
    end else begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        chk_hist_q[sh_t] <= chk_hist[sh_t-1];
        if (chk_rs_above[sh_t-1]) begin
          chk_hist_q[sh_t][HE_LIVE] <= 1'b0;
          chk_hist_q[sh_t][HE_PAR]  <= chk_hist[sh_t-1][HE_PAR] ^ chk_hist[sh_t-1][HE_LIVE];
        end else if (chk_pois_mask[sh_t-1]) begin
          chk_hist_q[sh_t][HE_POISON] <= 1'b1;
          chk_hist_q[sh_t][HE_PAR]    <= chk_hist[sh_t-1][HE_PAR] ^ !chk_hist[sh_t-1][HE_POISON];
        end
      end
    end
  end

  // Replayed bits
  wire [NSLOT-1:0] chk_rp_d;

  genvar gr;
  generate
    for (gr = 0; gr < NSLOT; gr = gr + 1) begin : g_rp
      wire chk_alloc_here = seq_alloc_valid && seq_alloc_slot == gr;
      wire chk_restart_here = chk_restart_go && chk_restart_at_slot == gr;
      assign chk_rp_d[gr] = !chk_alloc_here && (chk_restart_here || chk_rp_q[gr]);
    end
  endgenerate

  assign chk_replayed = chk_rp_q;

  // Uncorrected events
  wire chk_hist_poison_evt = chk_pend_restart && chk_hist_restart_poison;
  wire [NTAP-1:0] chk_pois_taps = chk_pois_mask & ~chk_tap_restartable;
  wire chk_pois_multi = |(chk_pois_taps & (chk_pois_taps - 1'b1));
  wire chk_log_any = drn_fifo_err || ctl_state_err || drn_hol_err || chk_hist_poison_evt || chk_rec_poison;
  wire chk_log_multi_d = chk_pois_multi ||
      (drn_fifo_err && (ctl_state_err || drn_hol_err || chk_hist_poison_evt || chk_rec_poison)) ||
      (ctl_state_err && (drn_hol_err || chk_hist_poison_evt || chk_rec_poison)) ||
      (drn_hol_err && (chk_hist_poison_evt || chk_rec_poison));

  // Log fields, a FIFO error is older than any row in flight
  reg [ERM_TAG_W-1:0] chk_log_tag_d;
  reg [SW-1:0] chk_log_slot_d;
  reg [ERM_ROW_W-1:0] chk_log_row_d;
  reg [ERM_STAGE_IDX_W-1:0] chk_log_stage_d;
  reg [ERM_LANE_IDX_W-1:0] chk_log_lane_d;
  reg [LTW-1:0] chk_log_type_d;

  always @* begin
    if (drn_fifo_err) begin
      chk_log_tag_d   = chk_slot_tag[drn_fifo_err_slot];
      chk_log_slot_d  = drn_fifo_err_slot;
      chk_log_row_d   = drn_fifo_err_row;
      chk_log_stage_d = ERM_LOG_STAGE_DRAIN;
      chk_log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      chk_log_type_d  = ERM_CHK_FIFOPAR[LTW-1:0];
    end else if (ctl_state_err) begin
      chk_log_tag_d   = {ERM_TAG_W{1'b0}};
      chk_log_slot_d  = {SW{1'b0}};
      chk_log_row_d   = {ERM_ROW_W{1'b0}};
      chk_log_stage_d = ERM_LOG_STAGE_CTRL;
      chk_log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      chk_log_type_d  = ERM_CHK_STATEPAR[LTW-1:0];
    end else if (drn_hol_err) begin
      chk_log_tag_d   = chk_slot_tag[drn_hol_slot];
      chk_log_slot_d  = drn_hol_slot;
      chk_log_row_d   = drn_hol_row;
      chk_log_stage_d = ERM_LOG_STAGE_DRAIN;
      chk_log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      chk_log_type_d  = ERM_CHK_TIMEOUT[LTW-1:0];
    end else if (chk_hist_pend_q) begin
      chk_log_tag_d   = chk_slot_tag[drn_exp_slot];
      chk_log_slot_d  = drn_exp_slot;
      chk_log_row_d   = drn_exp_row;
      chk_log_stage_d = chk_pend_hol_q ? ERM_LOG_STAGE_DRAIN : ERM_LOG_STAGE_CTRL;
      chk_log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      chk_log_type_d  = chk_pend_hol_q ? ERM_CHK_TIMEOUT[LTW-1:0] : ERM_CHK_HISTPAR[LTW-1:0];
    end else begin
      chk_log_tag_d   = chk_slot_tag[chk_pois_slot];
      chk_log_slot_d  = chk_pois_slot;
      chk_log_row_d   = chk_pois_row;
      chk_log_stage_d = chk_pois_stage;
      chk_log_lane_d  = chk_pois_lane;
      chk_log_type_d  = {1'b0, chk_pois_type};
    end
  end

  wire [CTL_W-1:0] chk_ctl_d = {
    chk_hist_pend_d,
    chk_pend_hol_d,
    chk_restart_go,
    chk_restart_go ? chk_restart_at_slot : {SW{1'b0}},
    chk_restart_go ? chk_restart_at_row : {ERM_ROW_W{1'b0}},
    chk_hist_poison_evt,
    chk_rp_d,
    chk_log_any,
    chk_log_tag_d,
    chk_log_slot_d,
    chk_log_row_d,
    chk_log_stage_d,
    chk_log_lane_d,
    chk_log_type_d,
    chk_log_multi_d,
    chk_log_any
  };

  // All three copies load the value computed from the vote. The keep attribute
  // stops synthesis from merging them.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ctl_a_q <= {CTL_W{1'b0}};
      chk_ctl_b_q <= {CTL_W{1'b0}};
      chk_ctl_c_q <= {CTL_W{1'b0}};
    end else begin
      chk_ctl_a_q <= chk_ctl_d;
      chk_ctl_b_q <= chk_ctl_d;
      chk_ctl_c_q <= chk_ctl_d;
    end
  end

  // Repairs: a vote, or a history error with nothing in flight
  reg chk_state_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state_fix_q <= 1'b0;
    end else begin
      chk_state_fix_q <= chk_ctl_err || (chk_hist_err && chk_hist_idle) || (chk_pend_idle && !chk_pend_hol_q);
    end
  end

  assign chk_state_fix = chk_state_fix_q;

  assign chk_restart_valid = chk_rs_valid_q;
  assign chk_restart_slot = chk_rs_slot_q;
  assign chk_restart_row = chk_rs_row_q;
  assign chk_restart_poison = chk_rs_poison_q;

  assign chk_log_valid = chk_log_valid_q;
  assign chk_log_tag = chk_log_tag_q;
  assign chk_log_slot = chk_log_slot_q;
  assign chk_log_row = chk_log_row_q;
  assign chk_log_stage = chk_log_stage_q;
  assign chk_log_lane = chk_log_lane_q;
  assign chk_log_type = chk_log_type_q;
  assign chk_log_multi = chk_log_multi_q;
  assign chk_uncorr_evt = chk_uncorr_q;

  // Drain taps
  wire [HE_W-1:0] chk_arr_ent = chk_hist[TAP_ARR];
  wire [HE_W-1:0] chk_acc_ent = chk_hist[TAP_ACC];

  assign chk_harr_valid = chk_arr_ent[HE_VALID];
  assign chk_harr_live = chk_arr_ent[HE_LIVE];
  assign chk_harr_slot = chk_arr_ent[HE_SLOT_LSB+:SW];
  assign chk_harr_row = chk_arr_ent[HE_ROW_LSB+:ERM_ROW_W];
  assign chk_harr_isn = chk_arr_ent[HE_ISN_LSB+:ERM_ISN_W];
  assign chk_harr_ok = !chk_tap_bad[TAP_ARR];
  assign chk_harr_poison = chk_arr_ent[HE_POISON];
  assign chk_hacc_valid = chk_acc_ent[HE_VALID];
  assign chk_hacc_live = chk_acc_ent[HE_LIVE];
  assign chk_hacc_poison = chk_acc_ent[HE_POISON];
  assign chk_hacc_slot = chk_acc_ent[HE_SLOT_LSB+:SW];
  assign chk_hacc_row = chk_acc_ent[HE_ROW_LSB+:ERM_ROW_W];
  assign chk_hacc_ok = !chk_tap_bad[TAP_ACC];

endmodule

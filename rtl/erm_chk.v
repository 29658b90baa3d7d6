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

    // Expected row given up by the drain
    input wire       drn_hol_err,
    input wire [3:0] drn_hol_slot,
    input wire [2:0] drn_hol_row,

    // Parity error in protected control state of the sequencer or drain
    input wire ctl_state_err,

    // Next row the sequencer will issue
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
  wire hist_pend_q;
  wire pend_hol_q;
  wire rs_valid_q;
  wire [SW-1:0] rs_slot_q;
  wire [ERM_ROW_W-1:0] rs_row_q;
  wire rs_poison_q;
  wire [NSLOT-1:0] rp_q;
  wire log_valid_q;
  wire [ERM_TAG_W-1:0] log_tag_q;
  wire [SW-1:0] log_slot_q;
  wire [ERM_ROW_W-1:0] log_row_q;
  wire [ERM_STAGE_IDX_W-1:0] log_stage_q;
  wire [ERM_LANE_IDX_W-1:0] log_lane_q;
  wire [LTW-1:0] log_type_q;
  wire log_multi_q;
  wire uncorr_q;

  localparam integer CTL_W = 4 + SW + ERM_ROW_W + NSLOT + 1 + ERM_TAG_W + SW + ERM_ROW_W +
      ERM_STAGE_IDX_W + ERM_LANE_IDX_W + LTW + 2;

  reg [CTL_W-1:0] ctl_a_q;
  reg [CTL_W-1:0] ctl_b_q;
  reg [CTL_W-1:0] ctl_c_q;

  wire [CTL_W-1:0] ctl_q = (ctl_a_q & ctl_b_q) | (ctl_a_q & ctl_c_q) | (ctl_b_q & ctl_c_q);
  wire ctl_err = |((ctl_a_q ^ ctl_b_q) | (ctl_a_q ^ ctl_c_q));

  assign {
    hist_pend_q,
    pend_hol_q,
    rs_valid_q,
    rs_slot_q,
    rs_row_q,
    rs_poison_q,
    rp_q,
    log_valid_q,
    log_tag_q,
    log_slot_q,
    log_row_q,
    log_stage_q,
    log_lane_q,
    log_type_q,
    log_multi_q,
    uncorr_q
  } = ctl_q;

  // Out of range slot numbers read as replayed, so they can only poison
  wire [SLOT_SPACE-1:0] rp_lookup = {{(SLOT_SPACE - NSLOT) {1'b1}}, rp_q};

  wire [ ERM_TAG_W-1:0] slot_tag                                          [0:SLOT_SPACE-1];

  genvar gt;
  generate
    for (gt = 0; gt < SLOT_SPACE; gt = gt + 1) begin : g_tag
      if (gt < NSLOT) begin : g_used
        assign slot_tag[gt] = seq_slot_tags[gt*ERM_TAG_W+:ERM_TAG_W];
      end else begin : g_spare
        assign slot_tag[gt] = {ERM_TAG_W{1'b0}};
      end
    end
  endgenerate

  // Issue history, tap 0 is the row at the sequencer's issue outputs. The row
  // presented in the cycle of a registered restart, or in the cycle after a
  // history error, was already on its way, so it enters dead.
  reg [HE_W-1:0] hist_q[1:TAP_ACC];
  wire [HE_W-1:0] hist[0:TAP_ACC];
  wire [HE_W-1:0] h0_raw;

  assign h0_raw[HE_VALID] = seq_iss_valid;
  assign h0_raw[HE_SLOT_LSB+:SW] = seq_iss_valid ? seq_iss_slot : {SW{1'b0}};
  assign h0_raw[HE_ROW_LSB+:ERM_ROW_W] = seq_iss_valid ? seq_iss_row : {ERM_ROW_W{1'b0}};
  assign h0_raw[HE_ISN_LSB+:ERM_ISN_W] = seq_iss_valid ? seq_iss_isn : {ERM_ISN_W{1'b0}};
  assign h0_raw[HE_LIVE] = seq_iss_valid && !rs_valid_q && !hist_pend_q;
  assign h0_raw[HE_POISON] = seq_iss_valid && seq_iss_poison;
  assign h0_raw[HE_PAR] = 1'b0;
  assign hist[0] = {^h0_raw, h0_raw[HE_PAR-1:0]};

  genvar gd;
  generate
    for (gd = 1; gd <= TAP_ACC; gd = gd + 1) begin : g_hist
      assign hist[gd] = hist_q[gd];
    end
  endgenerate

  // Records folded onto their taps, the lowest stage and step names a tap
  reg [NTAP-1:0] tap_det;
  reg [ERM_STAGE_IDX_W-1:0] tap_stage[0:NTAP-1];
  reg [ERM_LANE_IDX_W-1:0] tap_lane[0:NTAP-1];
  reg [ERM_CHK_TYPE_W-1:0] tap_type[0:NTAP-1];
  integer rec_s;
  integer rec_j;
  integer rec_t;

  always @* begin
    for (rec_t = 0; rec_t < NTAP; rec_t = rec_t + 1) begin
      tap_det[rec_t]   = 1'b0;
      tap_stage[rec_t] = {ERM_STAGE_IDX_W{1'b0}};
      tap_lane[rec_t]  = {ERM_LANE_IDX_W{1'b0}};
      tap_type[rec_t]  = {ERM_CHK_TYPE_W{1'b0}};
    end
    for (rec_s = STAGES - 1; rec_s >= 0; rec_s = rec_s - 1) begin
      for (rec_j = STEPS - 1; rec_j >= 0; rec_j = rec_j - 1) begin
        if (stg_rec_det[rec_s*STEPS+rec_j]) begin
          rec_t = TAP_REC + ERM_L * rec_s + rec_j;
          tap_det[rec_t] = 1'b1;
          tap_stage[rec_t] = rec_s[ERM_STAGE_IDX_W-1:0];
          tap_lane[rec_t] = stg_rec_lane[(rec_s*STEPS+rec_j)*ERM_LANE_IDX_W+:ERM_LANE_IDX_W];
          tap_type[rec_t] = stg_rec_type[(rec_s*STEPS+rec_j)*ERM_CHK_TYPE_W+:ERM_CHK_TYPE_W];
        end
      end
    end
    tap_det[TAP_DRN]   = drn_rec_det;
    tap_stage[TAP_DRN] = ERM_LOG_STAGE_DRAIN;
    tap_lane[TAP_DRN]  = {ERM_LANE_IDX_W{1'b0}};
    tap_type[TAP_DRN]  = drn_rec_type;
  end

  // Per tap state
  wire [NTAP-1:0] tap_bad;
  wire [NTAP-1:0] tap_fail;
  wire [NTAP-1:0] tap_restartable;
  wire [SW-1:0] tap_slot[0:NTAP-1];
  wire [ERM_ROW_W-1:0] tap_row[0:NTAP-1];

  generate
    for (gd = 0; gd < NTAP; gd = gd + 1) begin : g_tap
      wire [HE_W-1:0] ent = hist[gd];
      assign tap_bad[gd] = ^ent;
      assign tap_slot[gd] = ent[HE_SLOT_LSB+:SW];
      assign tap_row[gd] = ent[HE_ROW_LSB+:ERM_ROW_W];
      // A row already poisoned leaves poisoned, so its detections need no action
      assign tap_fail[gd] = tap_det[gd] && ent[HE_VALID] && ent[HE_LIVE] && !ent[HE_POISON];
      assign tap_restartable[gd] = tap_fail[gd] && !rp_lookup[ent[HE_SLOT_LSB+:SW]];
    end
  endgenerate

  // A flip anywhere in the stored history hides which row is which
  wire hist_err = |tap_bad[TAP_ACC:1];

  // Oldest restartable row, and everything failing beyond it is poisoned.
  // The oldest poisoned row, when there is one, is the oldest failing row, so
  // the log pick does not wait for the replayed lookup. Both picks are
  // one-hot over the taps and read out through AND-OR trees.
  wire [NTAP-1:0] rs_above;
  wire [NTAP-1:0] pois_mask;
  wire [NTAP-1:0] cand_hot;
  wire [NTAP-1:0] pois_hot;

  generate
    for (gd = 0; gd < NTAP; gd = gd + 1) begin : g_pick
      assign rs_above[gd]  = |tap_restartable[NTAP-1:gd];
      assign pois_mask[gd] = tap_fail[gd] && !rs_above[gd];
      if (gd == NTAP - 1) begin : g_top
        assign cand_hot[gd] = tap_restartable[gd];
        assign pois_hot[gd] = tap_fail[gd];
      end else begin : g_lower
        assign cand_hot[gd] = tap_restartable[gd] && !rs_above[gd+1];
        assign pois_hot[gd] = tap_fail[gd] && !(|tap_fail[NTAP-1:gd+1]);
      end
    end
  endgenerate

  wire rs_any = rs_above[0];
  wire pois_any = |(pois_hot & ~tap_restartable);

  reg [SW-1:0] cand_slot;
  reg [ERM_ROW_W-1:0] cand_row;
  reg [SW-1:0] pois_slot;
  reg [ERM_ROW_W-1:0] pois_row;
  reg [ERM_STAGE_IDX_W-1:0] pois_stage;
  reg [ERM_LANE_IDX_W-1:0] pois_lane;
  reg [ERM_CHK_TYPE_W-1:0] pois_type;
  integer sel_t;

  always @* begin
    cand_slot  = {SW{1'b0}};
    cand_row   = {ERM_ROW_W{1'b0}};
    pois_slot  = {SW{1'b0}};
    pois_row   = {ERM_ROW_W{1'b0}};
    pois_stage = {ERM_STAGE_IDX_W{1'b0}};
    pois_lane  = {ERM_LANE_IDX_W{1'b0}};
    pois_type  = {ERM_CHK_TYPE_W{1'b0}};
    for (sel_t = 0; sel_t < NTAP; sel_t = sel_t + 1) begin
      cand_slot  = cand_slot | ({SW{cand_hot[sel_t]}} & tap_slot[sel_t]);
      cand_row   = cand_row | ({ERM_ROW_W{cand_hot[sel_t]}} & tap_row[sel_t]);
      pois_slot  = pois_slot | ({SW{pois_hot[sel_t]}} & tap_slot[sel_t]);
      pois_row   = pois_row | ({ERM_ROW_W{pois_hot[sel_t]}} & tap_row[sel_t]);
      pois_stage = pois_stage | ({ERM_STAGE_IDX_W{pois_hot[sel_t]}} & tap_stage[sel_t]);
      pois_lane  = pois_lane | ({ERM_LANE_IDX_W{pois_hot[sel_t]}} & tap_lane[sel_t]);
      pois_type  = pois_type | ({ERM_CHK_TYPE_W{pois_hot[sel_t]}} & tap_type[sel_t]);
    end
  end

  // A history parity error overrides the record decisions. When the drain
  // waits for the very row the sequencer will issue next, no live row copy is
  // in flight, so we only clear the history and keep the slot's replay.
  // Otherwise the restart is registered one cycle later, because the drain
  // may accept its expected row in the cycle of the error, and the restart
  // must name the row after it.
  wire hist_idle = seq_next_valid && !rs_valid_q && !hist_pend_q &&
      seq_next_slot == drn_exp_slot && seq_next_row == drn_exp_row;
  // A drain timeout is handled like a history error, except for its log. The
  // drain has already moved past the row it gave up, and every row after it
  // is restarted in order.
  wire hist_kill = hist_err || drn_hol_err;
  wire hist_pend_d = hist_kill && !hist_idle && !hist_pend_q;
  wire pend_hol_d = hist_pend_d && !hist_err;
  wire rec_restart = rs_any && !hist_kill && !hist_pend_q;
  wire rec_poison = pois_any && !hist_kill;
  wire hist_restart_poison = rp_lookup[drn_exp_slot];

  // The drain may have accepted its last issued row in the cycle of the error.
  // When the row it waits for now is the sequencer's next one, nothing was in
  // flight, and we skip the restart so that the slot keeps its replay.
  wire pend_idle = hist_pend_q && seq_next_valid && !rs_valid_q &&
      seq_next_slot == drn_exp_slot && seq_next_row == drn_exp_row;
  wire pend_restart = hist_pend_q && !pend_idle;
  wire restart_go = rec_restart || pend_restart;
  wire [SW-1:0] restart_slot = hist_pend_q ? drn_exp_slot : cand_slot;
  wire [ERM_ROW_W-1:0] restart_row = hist_pend_q ? drn_exp_row : cand_row;

  // History shift with kill and poison, parity bits are toggled
  integer sh_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        hist_q[sh_t] <= {HE_W{1'b0}};
      end
    end else if (hist_kill) begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        hist_q[sh_t] <= {HE_W{1'b0}};
      end
    end else begin
      for (sh_t = 1; sh_t <= TAP_ACC; sh_t = sh_t + 1) begin
        hist_q[sh_t] <= hist[sh_t-1];
        if (rs_above[sh_t-1]) begin
          hist_q[sh_t][HE_LIVE] <= 1'b0;
          hist_q[sh_t][HE_PAR]  <= hist[sh_t-1][HE_PAR] ^ hist[sh_t-1][HE_LIVE];
        end else if (pois_mask[sh_t-1]) begin
          hist_q[sh_t][HE_POISON] <= 1'b1;
          hist_q[sh_t][HE_PAR]    <= hist[sh_t-1][HE_PAR] ^ !hist[sh_t-1][HE_POISON];
        end
      end
    end
  end

  // Replayed bits, cleared when the slot is allocated again
  wire [NSLOT-1:0] rp_d;

  genvar gr;
  generate
    for (gr = 0; gr < NSLOT; gr = gr + 1) begin : g_rp
      wire alloc_here = seq_alloc_valid && seq_alloc_slot == gr;
      wire restart_here = restart_go && restart_slot == gr;
      assign rp_d[gr] = !alloc_here && (restart_here || rp_q[gr]);
    end
  endgenerate

  assign chk_replayed = rp_q;

  // Uncorrected events of this cycle, and whether more than one met
  wire hist_poison_evt = pend_restart && hist_restart_poison;
  wire [NTAP-1:0] pois_taps = pois_mask & ~tap_restartable;
  wire pois_multi = |(pois_taps & (pois_taps - 1'b1));
  wire log_any = drn_fifo_err || ctl_state_err || drn_hol_err || hist_poison_evt || rec_poison;
  wire log_multi = pois_multi ||
      (drn_fifo_err && (ctl_state_err || drn_hol_err || hist_poison_evt || rec_poison)) ||
      (ctl_state_err && (drn_hol_err || hist_poison_evt || rec_poison)) ||
      (drn_hol_err && (hist_poison_evt || rec_poison));

  // Restart and log, a FIFO error is older than any row in flight
  reg [ERM_TAG_W-1:0] log_tag_d;
  reg [SW-1:0] log_slot_d;
  reg [ERM_ROW_W-1:0] log_row_d;
  reg [ERM_STAGE_IDX_W-1:0] log_stage_d;
  reg [ERM_LANE_IDX_W-1:0] log_lane_d;
  reg [LTW-1:0] log_type_d;

  always @* begin
    if (drn_fifo_err) begin
      log_tag_d   = slot_tag[drn_fifo_err_slot];
      log_slot_d  = drn_fifo_err_slot;
      log_row_d   = drn_fifo_err_row;
      log_stage_d = ERM_LOG_STAGE_DRAIN;
      log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      log_type_d  = ERM_CHK_FIFOPAR[LTW-1:0];
    end else if (ctl_state_err) begin
      log_tag_d   = {ERM_TAG_W{1'b0}};
      log_slot_d  = {SW{1'b0}};
      log_row_d   = {ERM_ROW_W{1'b0}};
      log_stage_d = ERM_LOG_STAGE_CTRL;
      log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      log_type_d  = ERM_CHK_STATEPAR[LTW-1:0];
    end else if (drn_hol_err) begin
      log_tag_d   = slot_tag[drn_hol_slot];
      log_slot_d  = drn_hol_slot;
      log_row_d   = drn_hol_row;
      log_stage_d = ERM_LOG_STAGE_DRAIN;
      log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      log_type_d  = ERM_CHK_TIMEOUT[LTW-1:0];
    end else if (hist_pend_q) begin
      log_tag_d   = slot_tag[drn_exp_slot];
      log_slot_d  = drn_exp_slot;
      log_row_d   = drn_exp_row;
      log_stage_d = pend_hol_q ? ERM_LOG_STAGE_DRAIN : ERM_LOG_STAGE_CTRL;
      log_lane_d  = {ERM_LANE_IDX_W{1'b0}};
      log_type_d  = pend_hol_q ? ERM_CHK_TIMEOUT[LTW-1:0] : ERM_CHK_HISTPAR[LTW-1:0];
    end else begin
      log_tag_d   = slot_tag[pois_slot];
      log_slot_d  = pois_slot;
      log_row_d   = pois_row;
      log_stage_d = pois_stage;
      log_lane_d  = pois_lane;
      log_type_d  = {1'b0, pois_type};
    end
  end

  wire [CTL_W-1:0] ctl_d = {
    hist_pend_d,
    pend_hol_d,
    restart_go,
    restart_go ? restart_slot : {SW{1'b0}},
    restart_go ? restart_row : {ERM_ROW_W{1'b0}},
    hist_poison_evt,
    rp_d,
    log_any,
    log_tag_d,
    log_slot_d,
    log_row_d,
    log_stage_d,
    log_lane_d,
    log_type_d,
    log_multi,
    log_any
  };

  // All three copies load the value computed from the vote, as in the
  // sequencer. The keep attribute stops synthesis from merging them.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_a_q <= {CTL_W{1'b0}};
      ctl_b_q <= {CTL_W{1'b0}};
      ctl_c_q <= {CTL_W{1'b0}};
    end else begin
      ctl_a_q <= ctl_d;
      ctl_b_q <= ctl_d;
      ctl_c_q <= ctl_d;
    end
  end

  // Repairs: a vote, or a history error with nothing in flight
  reg state_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_fix_q <= 1'b0;
    end else begin
      state_fix_q <= ctl_err || (hist_err && hist_idle) || (pend_idle && !pend_hol_q);
    end
  end

  assign chk_state_fix = state_fix_q;

  assign chk_restart_valid = rs_valid_q;
  assign chk_restart_slot = rs_slot_q;
  assign chk_restart_row = rs_row_q;
  assign chk_restart_poison = rs_poison_q;

  assign chk_log_valid = log_valid_q;
  assign chk_log_tag = log_tag_q;
  assign chk_log_slot = log_slot_q;
  assign chk_log_row = log_row_q;
  assign chk_log_stage = log_stage_q;
  assign chk_log_lane = log_lane_q;
  assign chk_log_type = log_type_q;
  assign chk_log_multi = log_multi_q;
  assign chk_uncorr_evt = uncorr_q;

  // Drain taps
  wire [HE_W-1:0] arr_ent = hist[TAP_ARR];
  wire [HE_W-1:0] acc_ent = hist[TAP_ACC];

  assign chk_harr_valid = arr_ent[HE_VALID];
  assign chk_harr_live = arr_ent[HE_LIVE];
  assign chk_harr_slot = arr_ent[HE_SLOT_LSB+:SW];
  assign chk_harr_row = arr_ent[HE_ROW_LSB+:ERM_ROW_W];
  assign chk_harr_isn = arr_ent[HE_ISN_LSB+:ERM_ISN_W];
  assign chk_harr_ok = !tap_bad[TAP_ARR];
  assign chk_harr_poison = arr_ent[HE_POISON];
  assign chk_hacc_valid = acc_ent[HE_VALID];
  assign chk_hacc_live = acc_ent[HE_LIVE];
  assign chk_hacc_poison = acc_ent[HE_POISON];
  assign chk_hacc_slot = acc_ent[HE_SLOT_LSB+:SW];
  assign chk_hacc_row = acc_ent[HE_ROW_LSB+:ERM_ROW_W];
  assign chk_hacc_ok = !tap_bad[TAP_ACC];

endmodule

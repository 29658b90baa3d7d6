// Result drain. We check every row that leaves the last stage against the
// issue history, wait two cycles for the checker's verdict, and accept rows
// strictly in command order. Accepted rows are written as result beats through
// a parity-protected FIFO (or straight to the output register when it is
// empty). The drain keeps the result credits, and it retires each slot when
// its last beat is taken, from a voted copy of the beat's slot and TLAST.
module erm_drain #(
    parameter integer VARIANT = 0,
    parameter integer LANES   = 16,
    parameter integer LANE_W  = 32
) (
    input wire clk,
    input wire rst_n,

    // Stage 7 output, sideband at t0 + TAP_ARR - M_LAT, partial at t0 + TAP_ARR
    input wire [              51:0] drn_sb_in,
    input wire [  LANES*LANE_W-1:0] drn_p_in,
    input wire [LANES*LANE_W/8-1:0] drn_ppar_in,
    input wire [               3:0] drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      drn_fpar_in,

    // History at the arrival tap
    input wire       chk_harr_valid,
    input wire       chk_harr_live,
    input wire [3:0] chk_harr_slot,
    input wire [2:0] chk_harr_row,
    input wire [7:0] chk_harr_isn,
    input wire       chk_harr_ok,
    input wire       chk_harr_poison,

    // History at the acceptance tap
    input wire       chk_hacc_valid,
    input wire       chk_hacc_live,
    input wire       chk_hacc_poison,
    input wire [3:0] chk_hacc_slot,
    input wire [2:0] chk_hacc_row,
    input wire       chk_hacc_ok,

    // Slot allocation notice
    input wire       seq_alloc_valid,
    input wire [3:0] seq_alloc_slot,
    input wire [3:0] seq_alloc_rows,
    input wire [7:0] seq_alloc_tag,

    // Result credits
    output wire [6:0] drn_cred_avail,
    input  wire       seq_cred_take,
    input  wire [3:0] seq_cred_num,

    // Next row to issue
    input wire [3:0] seq_next_slot,
    input wire [2:0] seq_next_row,

    // Detection record, registered, tap TAP_ARR + 1
    output wire       drn_rec_det,
    output wire [3:0] drn_rec_type,

    // Expected row
    output wire [3:0] drn_exp_slot,
    output wire [2:0] drn_exp_row,

    // Result port
    output wire         m_r_tvalid,
    input  wire         m_r_tready,
    output wire [511:0] m_r_tdata,
    output wire [ 80:0] m_r_tuser,
    output wire         m_r_tlast,

    // Retire
    output wire       drn_retire_valid,
    output wire [3:0] drn_retire_slot,
    output wire       drn_retire_poison,
    output wire [3:0] drn_retire_flags,

    // Result FIFO parity failure
    output wire       drn_fifo_err,
    output wire [3:0] drn_fifo_err_slot,
    output wire [2:0] drn_fifo_err_row,

    // Slot table parity error
    output wire drn_state_err,

    // Drain timeout, registered
    output wire       drn_hol_err,
    output wire [3:0] drn_hol_slot,
    output wire [2:0] drn_hol_row,

    // Vote repair
    output wire drn_vote_fix,

    output wire drn_empty
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam integer DATA_W = LANES * LANE_W;
  localparam integer PAR_W = DATA_W / 8;
  localparam integer R_PAR_W = ERM_R_W / 8;

  // Slot table entry, three copies with a parity bit each
  localparam integer ENT_LAST_LSB = 0;
  localparam integer ENT_TAG_LSB = ERM_ROW_W;
  localparam integer ENT_PAR = ENT_TAG_LSB + ERM_TAG_W;
  localparam integer ENT_W = ENT_PAR + 1;
  localparam integer TAB_W = 3 * ENT_W;

  // Stored beat fields, the low bits match the result TUSER
  localparam integer META_LAST = ERM_RU_META_W;
  localparam integer META_SLOT_LSB = META_LAST + 1;
  localparam integer META_W = META_SLOT_LSB + ERM_SLOT_W;

  // Output register metadata
  localparam integer OUT_LAST = ERM_RU_META_W;
  localparam integer OUT_W = OUT_LAST + 1;

  // Result FIFO word
  localparam integer FIFO_PAR_LSB = DATA_W;
  localparam integer FIFO_META_LSB = FIFO_PAR_LSB + PAR_W;
  localparam integer FIFO_MPAR = FIFO_META_LSB + META_W;
  localparam integer FIFO_W = FIFO_MPAR + 1;
  localparam integer FIFO_AW = $clog2(ERM_FIFO_ROWS);
  localparam integer FIFO_CNT_W = FIFO_AW + 1;

  localparam [ERM_CHK_TYPE_W-1:0] REC_NONE = ERM_CHK_NONE[ERM_CHK_TYPE_W-1:0];
  localparam [ERM_CHK_TYPE_W-1:0] REC_LOST = ERM_CHK_LOST[ERM_CHK_TYPE_W-1:0];
  localparam [ERM_CHK_TYPE_W-1:0] REC_PPAR = ERM_CHK_PPAR[ERM_CHK_TYPE_W-1:0];
  localparam [ERM_CHK_TYPE_W-1:0] REC_FLGPAR = ERM_CHK_FLGPAR[ERM_CHK_TYPE_W-1:0];

  localparam integer SLOT_LAST_INT = ERM_SLOTS - 1;
  localparam [ERM_SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[ERM_SLOT_W-1:0];
  localparam [ERM_SLOT_W-1:0] SLOT_COUNT = ERM_SLOTS[ERM_SLOT_W-1:0];
  localparam [ERM_CRED_W-1:0] CRED_RESET = ERM_FIFO_ROWS[ERM_CRED_W-1:0];
  localparam [FIFO_CNT_W-1:0] FIFO_ONE = {{(FIFO_CNT_W - 1) {1'b0}}, 1'b1};
  localparam [3:0] ROWS_MAX = ERM_ROWS_MAX[3:0];
  localparam integer WAIT_LAST_INT = ERM_DRN_WAIT - 1;
  localparam [ERM_DRN_WAIT_W-1:0] WAIT_LAST = WAIT_LAST_INT[ERM_DRN_WAIT_W-1:0];

  genvar byte_idx;
  genvar dly_idx;
  integer slot_idx;

  // Triplicated control state, voted values under the usual register names
  wire [ERM_SLOT_W-1:0] drn_ld_slot_q;
  wire [ERM_ROW_W-1:0] drn_ld_row_q;
  wire drn_ret_last;
  wire [ERM_SLOT_W-1:0] drn_ret_slot;
  wire [ERM_SLOT_W-1:0] drn_open_cnt;
  wire [ERM_SLOT_W-1:0] drn_live_cnt;
  wire drn_hol_err_q;
  wire [ERM_SLOT_W-1:0] drn_hol_slot_q;
  wire [ERM_ROW_W-1:0] drn_hol_row_q;
  wire [ERM_DRN_WAIT_W-1:0] drn_wait_cnt;
  wire drn_fifo_err_q;
  wire [ERM_SLOT_W-1:0] drn_fifo_err_slot_q;
  wire [ERM_ROW_W-1:0] drn_fifo_err_row_q;
  wire drn_state_err_q;
  wire [ERM_SLOT_W-1:0] drn_exp_slot_q;
  wire [ERM_ROW_W-1:0] drn_exp_row_q;
  wire [ERM_FLAG_W-1:0] drn_flag_acc;
  wire drn_valid_a1;
  wire drn_valid_a2;
  wire drn_fail_a1;
  wire drn_fail_a2;
  wire drn_rec_det_q;
  wire [ERM_CHK_TYPE_W-1:0] drn_rec_type_q;
  wire [FIFO_AW-1:0] drn_wptr;
  wire [FIFO_AW-1:0] drn_rptr;
  wire [FIFO_CNT_W-1:0] drn_ram_cnt;
  wire drn_rd_valid;
  wire drn_out_valid;
  wire drn_ret_poison_acc;
  wire [ERM_CRED_W-1:0] drn_cred;

  localparam integer RET_W = ERM_SLOT_W + ERM_ROW_W + 1 + ERM_SLOT_W;
  localparam integer HOL_W = 2 * ERM_SLOT_W + 1 + ERM_SLOT_W + ERM_ROW_W + ERM_DRN_WAIT_W;
  localparam integer REPORT_W = 1 + ERM_SLOT_W + ERM_ROW_W + 1;
  localparam integer CTL_W = RET_W + HOL_W + REPORT_W + ERM_SLOT_W + ERM_ROW_W + ERM_FLAG_W + 4 +
      1 + ERM_CHK_TYPE_W + 2 * FIFO_AW + FIFO_CNT_W + 3 + ERM_CRED_W;

  // The failed bits reset to 1 and the credits to a full FIFO
  localparam [CTL_W-1:0] CTL_RESET = {
    {(RET_W + HOL_W + REPORT_W + ERM_SLOT_W + ERM_ROW_W + ERM_FLAG_W + 2) {1'b0}},
    2'b11,
    {(1 + ERM_CHK_TYPE_W + 2 * FIFO_AW + FIFO_CNT_W + 3) {1'b0}},
    CRED_RESET
  };

  reg [CTL_W-1:0] drn_ctl_a_q;
  reg [CTL_W-1:0] drn_ctl_b_q;
  reg [CTL_W-1:0] drn_ctl_c_q;

  wire [CTL_W-1:0] drn_ctl_q = (drn_ctl_a_q & drn_ctl_b_q) | (drn_ctl_a_q & drn_ctl_c_q) |
      (drn_ctl_b_q & drn_ctl_c_q);
  wire drn_ctl_err = |((drn_ctl_a_q ^ drn_ctl_b_q) | (drn_ctl_a_q ^ drn_ctl_c_q));

  assign {
    drn_ld_slot_q,
    drn_ld_row_q,
    drn_ret_last,
    drn_ret_slot,
    drn_open_cnt,
    drn_live_cnt,
    drn_hol_err_q,
    drn_hol_slot_q,
    drn_hol_row_q,
    drn_wait_cnt,
    drn_fifo_err_q,
    drn_fifo_err_slot_q,
    drn_fifo_err_row_q,
    drn_state_err_q,
    drn_exp_slot_q,
    drn_exp_row_q,
    drn_flag_acc,
    drn_valid_a1,
    drn_valid_a2,
    drn_fail_a1,
    drn_fail_a2,
    drn_rec_det_q,
    drn_rec_type_q,
    drn_wptr,
    drn_rptr,
    drn_ram_cnt,
    drn_rd_valid,
    drn_out_valid,
    drn_ret_poison_acc,
    drn_cred
  } = drn_ctl_q;

  // Sideband delay to the partial
  reg [ERM_SB_W-1:0] drn_sb_dly[0:M_LAT-1];
  wire [M_LAT-1:0] drn_sb_dly_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_sb_dly[0] <= {ERM_SB_W{1'b0}};
    end else begin
      drn_sb_dly[0] <= drn_sb_in;
    end
  end

  generate
    for (dly_idx = 1; dly_idx < M_LAT; dly_idx = dly_idx + 1) begin : g_sb_dly
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drn_sb_dly[dly_idx] <= {ERM_SB_W{1'b0}};
        end else begin
          drn_sb_dly[dly_idx] <= drn_sb_dly[dly_idx-1];
        end
      end
    end

    for (dly_idx = 0; dly_idx < M_LAT; dly_idx = dly_idx + 1) begin : g_sb_busy
      assign drn_sb_dly_valid[dly_idx] = drn_sb_dly[dly_idx][ERM_SB_VALID];
    end
  endgenerate

  wire [ERM_SB_W-1:0] drn_sb_a0 = drn_sb_dly[M_LAT-1];
  wire drn_sb_busy = |drn_sb_dly_valid;

  // Arrival checks
  wire drn_chk_a0 = chk_harr_valid & chk_harr_live & chk_harr_ok;

  wire drn_sb_id_ok_a0 = drn_sb_a0[ERM_SB_VALID] &
      (drn_sb_a0[ERM_SB_SLOT_LSB+:ERM_SLOT_W] == chk_harr_slot) &
      (drn_sb_a0[ERM_SB_ROW_LSB+:ERM_ROW_W] == chk_harr_row) &
      (drn_sb_a0[ERM_SB_ISN_LSB+:ERM_ISN_W] == chk_harr_isn);

  wire drn_lost_a0 = ~drn_sb_id_ok_a0 | (^drn_sb_a0);

  wire [PAR_W-1:0] drn_pcalc_a0;

  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_par_a0
      assign drn_pcalc_a0[byte_idx] = ^drn_p_in[8*byte_idx+:8];
    end
  endgenerate

  wire drn_ppar_err_a0 = |(drn_pcalc_a0 ^ drn_ppar_in);
  wire drn_fpar_err_a0 = ^{drn_flags_in, drn_failed_in, drn_fpar_in};
  wire drn_arr_err_a0 = drn_lost_a0 | drn_ppar_err_a0 | drn_fpar_err_a0;

  // A live row that arrives failed but unpoisoned has lost the record of its
  // check. We make the record here, so the row is restarted or poisoned
  // instead of being dropped for ever.
  wire drn_orphan_a0 = drn_failed_in & ~chk_harr_poison;

  wire drn_rec_det_d = drn_chk_a0 & (drn_arr_err_a0 | drn_orphan_a0);
  reg [ERM_CHK_TYPE_W-1:0] drn_rec_type_d;

  always @* begin
    if (!drn_chk_a0) begin
      drn_rec_type_d = REC_NONE;
    end else if (drn_lost_a0) begin
      drn_rec_type_d = REC_LOST;
    end else if (drn_ppar_err_a0) begin
      drn_rec_type_d = REC_PPAR;
    end else if (drn_fpar_err_a0) begin
      drn_rec_type_d = REC_FLGPAR;
    end else if (drn_orphan_a0) begin
      drn_rec_type_d = REC_LOST;
    end else begin
      drn_rec_type_d = REC_NONE;
    end
  end

  // Arrival pipeline, A1 and A2
  wire drn_fail_a1_d = ~drn_chk_a0 | drn_arr_err_a0 | drn_failed_in;

  // The flags parity is carried without the failed bit, which has been folded
  // into drn_fail_a1. A flip in these registers poisons the beat later.
  reg [DATA_W-1:0] drn_p_a1;
  reg [PAR_W-1:0] drn_ppar_a1;
  reg [ERM_FLAG_W-1:0] drn_flags_a1;
  reg drn_fpar_a1;
  reg [DATA_W-1:0] drn_p_a2;
  reg [PAR_W-1:0] drn_ppar_a2;
  reg [ERM_FLAG_W-1:0] drn_flags_a2;
  reg drn_fpar_a2;

  always @(posedge clk) begin
    if (chk_harr_valid) begin
      drn_p_a1     <= drn_p_in;
      drn_ppar_a1  <= drn_ppar_in;
      drn_flags_a1 <= drn_flags_in;
      drn_fpar_a1  <= drn_fpar_in ^ drn_failed_in;
    end
    if (drn_valid_a1) begin
      drn_p_a2     <= drn_p_a1;
      drn_ppar_a2  <= drn_ppar_a1;
      drn_flags_a2 <= drn_flags_a1;
      drn_fpar_a2  <= drn_fpar_a1;
    end
  end

  // Slot table
  reg [TAB_W-1:0] drn_slot_tab[0:ERM_SLOTS-1];

  wire [ERM_ROW_W-1:0] drn_alloc_last = seq_alloc_rows[ERM_ROW_W-1:0] - 1'b1;

  // A row count outside 1 to 8 is stored with bad parity in every copy, so
  // its beats leave poisoned
  wire drn_alloc_bad = (seq_alloc_rows == 4'd0) | (seq_alloc_rows > ROWS_MAX);
  wire [ENT_W-1:0] drn_alloc_ent = {
    ^{seq_alloc_tag, drn_alloc_last, drn_alloc_bad}, seq_alloc_tag, drn_alloc_last
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin
        drn_slot_tab[slot_idx] <= {TAB_W{1'b0}};
      end
    end else if (seq_alloc_valid) begin
      drn_slot_tab[seq_alloc_slot] <= {drn_alloc_ent, drn_alloc_ent, drn_alloc_ent};
    end
  end

  // Slot table read. We poison the beat on a parity error or a disagreement in
  // any copy, but take the row count and tag from the vote when every parity is
  // good, and otherwise from the first copy with good parity. The vote outvotes
  // two flips in one copy, and the parity pick survives one flip in each of two
  // copies. Parity alone is not enough, because a flipped row count would hang
  // the drain on a row that never comes or cut the instruction short.
  function [ENT_PAR-1:0] tab_pick;
    input [TAB_W-1:0] tab;
    reg [ENT_W-1:0] ent_a;
    reg [ENT_W-1:0] ent_b;
    reg [ENT_W-1:0] ent_c;
    begin
      ent_a = tab[0+:ENT_W];
      ent_b = tab[ENT_W+:ENT_W];
      ent_c = tab[2*ENT_W+:ENT_W];
      if (!((^ent_a) | (^ent_b) | (^ent_c))) begin
        tab_pick = (ent_a[ENT_PAR-1:0] & ent_b[ENT_PAR-1:0]) |
            (ent_a[ENT_PAR-1:0] & ent_c[ENT_PAR-1:0]) | (ent_b[ENT_PAR-1:0] & ent_c[ENT_PAR-1:0]);
      end else if (!(^ent_a)) begin
        tab_pick = ent_a[ENT_PAR-1:0];
      end else if (!(^ent_b)) begin
        tab_pick = ent_b[ENT_PAR-1:0];
      end else begin
        tab_pick = ent_c[ENT_PAR-1:0];
      end
    end
  endfunction

  function tab_err;
    input [TAB_W-1:0] tab;
    begin
      tab_err = (^tab[0+:ENT_W]) | (^tab[ENT_W+:ENT_W]) | (^tab[2*ENT_W+:ENT_W]) |
          (tab[0+:ENT_W] != tab[ENT_W+:ENT_W]) | (tab[0+:ENT_W] != tab[2*ENT_W+:ENT_W]);
    end
  endfunction

  // Expected row
  wire [TAB_W-1:0] drn_tab_a2 = drn_slot_tab[drn_exp_slot_q];
  wire [ENT_PAR-1:0] drn_ent_a2 = tab_pick(drn_tab_a2);
  wire [ERM_ROW_W-1:0] drn_last_row_a2 = drn_ent_a2[ENT_LAST_LSB+:ERM_ROW_W];
  wire [ERM_TAG_W-1:0] drn_tag_a2 = drn_ent_a2[ENT_TAG_LSB+:ERM_TAG_W];
  wire drn_ent_err_a2 = tab_err(drn_tab_a2);

  // Acceptance
  wire drn_match_a2 = chk_hacc_valid & chk_hacc_live & chk_hacc_ok &
      (chk_hacc_slot == drn_exp_slot_q) & (chk_hacc_row == drn_exp_row_q);

  wire drn_acc_a2 = drn_match_a2 & (~drn_fail_a2 | chk_hacc_poison);

  // Head-of-line wait. An expected row that has been issued must be accepted
  // within ERM_DRN_WAIT cycles. Past that we write it as a poisoned beat in its
  // own place and report it, and the checker restarts from the row after it.
  // The row counts as unissued while it is the next one the sequencer will
  // issue, except when every slot is issued and the pointer has wrapped onto
  // row 0 of the oldest slot.
  //
  // The live count holds the instructions that took credits (with their first
  // row) and have not retired. Their rows issue back to back, so every slot is
  // issued when the count reaches ERM_SLOTS. The open count leaves out the ones
  // whose last row the drain has taken, and is zero when the drain waits for
  // the next command.
  wire drn_exp_at_next = (seq_next_slot == drn_exp_slot_q) & (seq_next_row == drn_exp_row_q);
  wire drn_all_issued = drn_live_cnt == SLOT_COUNT;
  wire drn_exp_open = drn_open_cnt != {ERM_SLOT_W{1'b0}};
  wire drn_exp_unissued = drn_exp_at_next & ~(drn_all_issued & drn_exp_open);
  wire drn_hol_fire = ~drn_exp_unissued & ~drn_acc_a2 & (drn_wait_cnt == WAIT_LAST);
  wire [ERM_DRN_WAIT_W-1:0] drn_wait_cnt_d = (drn_exp_unissued | drn_acc_a2 | drn_hol_fire) ?
      {ERM_DRN_WAIT_W{1'b0}} : drn_wait_cnt + 1'b1;

  wire drn_take_a2 = drn_acc_a2 | drn_hol_fire;
  wire drn_poison_a2 = chk_hacc_poison | drn_ent_err_a2 | drn_hol_fire;
  wire drn_last_a2 = drn_exp_row_q == drn_last_row_a2;
  wire drn_ins_done_a2 = drn_take_a2 & drn_last_a2;

  reg [ERM_SLOT_W-1:0] drn_open_cnt_d;
  reg [ERM_SLOT_W-1:0] drn_live_cnt_d;

  always @* begin
    if (seq_cred_take & ~drn_ins_done_a2) begin
      drn_open_cnt_d = drn_open_cnt + 1'b1;
    end else if (~seq_cred_take & drn_ins_done_a2) begin
      drn_open_cnt_d = drn_open_cnt - 1'b1;
    end else begin
      drn_open_cnt_d = drn_open_cnt;
    end

    if (seq_cred_take & ~drn_retire_valid) begin
      drn_live_cnt_d = drn_live_cnt + 1'b1;
    end else if (~seq_cred_take & drn_retire_valid) begin
      drn_live_cnt_d = drn_live_cnt - 1'b1;
    end else begin
      drn_live_cnt_d = drn_live_cnt;
    end
  end

  reg [ERM_SLOT_W-1:0] drn_exp_slot_d;
  reg [ ERM_ROW_W-1:0] drn_exp_row_d;

  always @* begin
    drn_exp_slot_d = drn_exp_slot_q;
    drn_exp_row_d  = drn_exp_row_q;
    if (drn_take_a2) begin
      if (drn_last_a2) begin
        drn_exp_row_d = {ERM_ROW_W{1'b0}};
        drn_exp_slot_d = (drn_exp_slot_q == SLOT_LAST) ? {ERM_SLOT_W{1'b0}} : drn_exp_slot_q + 1'b1;
      end else begin
        drn_exp_row_d = drn_exp_row_q + 1'b1;
      end
    end
  end

  // A flags flip in the arrival registers is stored as a meta parity error, so
  // the beat leaves poisoned and is reported at the FIFO read
  wire drn_ferr_a2 = ~drn_poison_a2 & (^{drn_flags_a2, drn_fpar_a2});

  // The FIFO holds each row's own flags. They are accumulated over the
  // instruction only when a beat enters the output register, so that a beat
  // poisoned at the FIFO read adds nothing to the beats after it.
  wire [ERM_FLAG_W-1:0] drn_flags_own_a2 = drn_poison_a2 ? {ERM_FLAG_W{1'b0}} : drn_flags_a2;

  wire drn_state_err_d = drn_acc_a2 & drn_ent_err_a2;

  // The repair report stays out of the vote, because a disagreement in its own
  // copies would report itself again
  reg drn_vote_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_vote_fix_q <= 1'b0;
    end else begin
      drn_vote_fix_q <= drn_ctl_err;
    end
  end

  assign drn_state_err = drn_state_err_q;
  assign drn_vote_fix  = drn_vote_fix_q;

  // Accepted beat
  wire [DATA_W-1:0] drn_data_a2 = drn_poison_a2 ? {DATA_W{1'b0}} : drn_p_a2;
  wire [PAR_W-1:0] drn_dpar_a2 = drn_poison_a2 ? {PAR_W{1'b0}} : drn_ppar_a2;

  wire [META_W-1:0] drn_meta_a2 = {
    drn_exp_slot_q, drn_last_a2, drn_tag_a2, drn_exp_row_q, drn_flags_own_a2, drn_poison_a2
  };

  wire drn_mpar_a2 = (^drn_meta_a2) ^ drn_ferr_a2;

  wire [PAR_W-1:0] drn_pcalc_a2;

  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_par_a2
      assign drn_pcalc_a2[byte_idx] = ^drn_p_a2[8*byte_idx+:8];
    end
  endgenerate

  wire drn_byp_err_a2 = ~drn_poison_a2 & ((|(drn_pcalc_a2 ^ drn_ppar_a2)) | drn_ferr_a2);

  // Result FIFO
  wire drn_out_load = ~drn_out_valid | m_r_tready;
  wire drn_rd_take = drn_out_load & drn_rd_valid;
  wire drn_ram_empty = drn_ram_cnt == {FIFO_CNT_W{1'b0}};
  wire drn_ram_re = ~drn_ram_empty & (~drn_rd_valid | drn_rd_take);
  wire drn_byp = drn_take_a2 & drn_out_load & ~drn_rd_valid & drn_ram_empty;

  // Every accepted beat is written, also on a bypass, which then skips the
  // entry. This keeps the result port ready off the RAM write enable.
  wire drn_ram_we = drn_take_a2;
  wire [FIFO_W-1:0] drn_ram_wdata = {drn_mpar_a2, drn_meta_a2, drn_dpar_a2, drn_data_a2};
  wire [FIFO_W-1:0] drn_ram_rdata;

  erm_ram_1r1w #(
      .DEPTH(ERM_FIFO_ROWS),
      .WIDTH(FIFO_W),
      .AW   (FIFO_AW)
  ) u_fifo_ram (
      .clk      (clk),
      .ram_we   (drn_ram_we),
      .ram_waddr(drn_wptr),
      .ram_wdata(drn_ram_wdata),
      .ram_re   (drn_ram_re),
      .ram_raddr(drn_rptr),
      .ram_rdata(drn_ram_rdata)
  );

  wire [FIFO_AW-1:0] drn_wptr_d = drn_ram_we ? drn_wptr + 1'b1 : drn_wptr;
  wire [FIFO_AW-1:0] drn_rptr_d = (drn_ram_re | drn_byp) ? drn_rptr + 1'b1 : drn_rptr;
  wire drn_rd_valid_d = drn_ram_re | (drn_rd_valid & ~drn_rd_take);
  reg [FIFO_CNT_W-1:0] drn_ram_cnt_d;

  always @* begin
    if (drn_ram_we & ~drn_byp & ~drn_ram_re) begin
      drn_ram_cnt_d = drn_ram_cnt + FIFO_ONE;
    end else if (~drn_ram_we & drn_ram_re) begin
      drn_ram_cnt_d = drn_ram_cnt - FIFO_ONE;
    end else begin
      drn_ram_cnt_d = drn_ram_cnt;
    end
  end

  // FIFO read check
  wire [DATA_W-1:0] drn_data_rd = drn_ram_rdata[DATA_W-1:0];
  wire [PAR_W-1:0] drn_dpar_rd = drn_ram_rdata[FIFO_PAR_LSB+:PAR_W];
  wire [META_W-1:0] drn_meta_rd = drn_ram_rdata[FIFO_META_LSB+:META_W];
  wire drn_mpar_rd = drn_ram_rdata[FIFO_MPAR];

  wire [PAR_W-1:0] drn_pcalc_rd;

  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_par_rd
      assign drn_pcalc_rd[byte_idx] = ^drn_data_rd[8*byte_idx+:8];
    end
  endgenerate

  wire drn_err_rd = (|(drn_pcalc_rd ^ drn_dpar_rd)) | (^{drn_meta_rd, drn_mpar_rd});

  // Output register load
  wire drn_load_beat = drn_rd_take | drn_byp;
  wire [ERM_RU_ROW_LSB-1:0] drn_meta_ld = drn_rd_take ? drn_meta_rd[ERM_RU_ROW_LSB-1:0] :
      drn_meta_a2[ERM_RU_ROW_LSB-1:0];
  wire drn_err_ld = drn_rd_take ? drn_err_rd : drn_byp_err_a2;
  wire [ERM_FLAG_W-1:0] drn_own_ld = drn_err_ld ? {ERM_FLAG_W{1'b0}} :
      drn_meta_ld[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];

  // Slot, row, tag and TLAST of the loaded beat come from voted state and the
  // slot table rather than from the stored beat. Beats reach the output
  // register in the order the drain took them, so drn_ld_* follows the same
  // walk as the expected row. A flip in the FIFO then poisons only its own
  // beat and can never misframe the instruction or move its retire.
  wire [ENT_PAR-1:0] drn_ent_ld = tab_pick(drn_slot_tab[drn_ld_slot_q]);
  wire [ERM_TAG_W-1:0] drn_tag_ld = drn_ent_ld[ENT_TAG_LSB+:ERM_TAG_W];
  wire drn_last_ld = drn_ld_row_q == drn_ent_ld[ENT_LAST_LSB+:ERM_ROW_W];

  reg [ERM_SLOT_W-1:0] drn_ld_slot_d;
  reg [ERM_ROW_W-1:0] drn_ld_row_d;

  always @* begin
    drn_ld_slot_d = drn_ld_slot_q;
    drn_ld_row_d  = drn_ld_row_q;
    if (drn_load_beat) begin
      if (drn_last_ld) begin
        drn_ld_row_d  = {ERM_ROW_W{1'b0}};
        drn_ld_slot_d = (drn_ld_slot_q == SLOT_LAST) ? {ERM_SLOT_W{1'b0}} : drn_ld_slot_q + 1'b1;
      end else begin
        drn_ld_row_d = drn_ld_row_q + 1'b1;
      end
    end
  end

  // Instruction flags up to the loaded beat, restarting at row 0
  wire [ERM_FLAG_W-1:0] drn_flags_ld = drn_own_ld |
      ((drn_ld_row_q == {ERM_ROW_W{1'b0}}) ? {ERM_FLAG_W{1'b0}} : drn_flag_acc);
  wire [ERM_FLAG_W-1:0] drn_flag_acc_d = drn_load_beat ? drn_flags_ld : drn_flag_acc;

  wire drn_poison_ld = drn_meta_ld[ERM_RU_POISON_BIT] | drn_err_ld;
  wire [OUT_W-1:0] drn_meta_out = {
    drn_last_ld, drn_tag_ld, drn_ld_row_q, drn_flags_ld, drn_poison_ld
  };

  // The beat's TUSER parity is made here, where its metadata is last checked,
  // over the TUSER fields and TLAST. The data byte parity is the stage 7
  // parity carried from the FIFO or the arrival registers, and is never made
  // again. Poison and flags wait for the FIFO read check, so they join the
  // parity tree last.
  wire drn_upar_early = ^{drn_last_ld, drn_tag_ld, drn_ld_row_q};
  wire drn_upar_ld = drn_upar_early ^ (^{drn_flags_ld, drn_poison_ld});

  // Output register. TUSER and TLAST are reset so the port reads zero until
  // the first beat, the data is not.
  reg [DATA_W-1:0] drn_out_data;
  reg [PAR_W-1:0] drn_out_dpar;
  reg [OUT_W-1:0] drn_out_meta;
  reg drn_out_upar;

  wire drn_out_valid_d = drn_out_load ? (drn_rd_valid | drn_byp) : drn_out_valid;

  always @(posedge clk) begin
    if (drn_rd_take) begin
      drn_out_data <= drn_err_rd ? {DATA_W{1'b0}} : drn_data_rd;
    end else if (drn_byp) begin
      drn_out_data <= drn_byp_err_a2 ? {DATA_W{1'b0}} : drn_data_a2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_out_dpar <= {PAR_W{1'b0}};
      drn_out_meta <= {OUT_W{1'b0}};
      drn_out_upar <= 1'b0;
    end else begin
      if (drn_rd_take) begin
        drn_out_dpar <= drn_err_rd ? {PAR_W{1'b0}} : drn_dpar_rd;
      end else if (drn_byp) begin
        drn_out_dpar <= drn_byp_err_a2 ? {PAR_W{1'b0}} : drn_dpar_a2;
      end
      if (drn_load_beat) begin
        drn_out_meta <= drn_meta_out;
        drn_out_upar <= drn_upar_ld;
      end
    end
  end

  // FIFO error report
  wire drn_fifo_err_d = drn_load_beat & drn_err_ld;
  wire [ERM_SLOT_W-1:0] drn_fifo_err_slot_d = drn_load_beat ? drn_ld_slot_q : drn_fifo_err_slot_q;
  wire [ERM_ROW_W-1:0] drn_fifo_err_row_d = drn_load_beat ? drn_ld_row_q : drn_fifo_err_row_q;

  // Retire, from the voted TLAST and slot of the beat in the output register.
  // The retire is made in the cycle the TLAST beat is taken, as the vote sits
  // on flops ahead of the TREADY gate. TLAST on the port is a plain register
  // under upar, so its flip reaches the receiver and never the retire.
  wire drn_out_take = drn_out_valid & m_r_tready;
  wire drn_out_poison = drn_out_meta[ERM_RU_POISON_BIT];

  wire drn_ret_last_d = drn_out_load ? drn_load_beat & drn_last_ld : drn_ret_last;
  wire [ERM_SLOT_W-1:0] drn_ret_slot_d = drn_load_beat ? drn_ld_slot_q : drn_ret_slot;

  wire drn_ret_poison_acc_d = drn_out_take ? ~drn_ret_last & (drn_ret_poison_acc | drn_out_poison) :
      drn_ret_poison_acc;

  // Credits
  wire [ERM_CRED_W-1:0] drn_cred_dec = seq_cred_take ?
      {{(ERM_CRED_W - 4) {1'b0}}, seq_cred_num} : {ERM_CRED_W{1'b0}};
  wire [ERM_CRED_W-1:0] drn_cred_d = drn_cred - drn_cred_dec +
      {{(ERM_CRED_W - 1) {1'b0}}, drn_out_take};

  // Next control state
  wire [ERM_SLOT_W-1:0] drn_hol_slot_d = drn_hol_fire ? drn_exp_slot_q : drn_hol_slot_q;
  wire [ERM_ROW_W-1:0] drn_hol_row_d = drn_hol_fire ? drn_exp_row_q : drn_hol_row_q;

  wire [CTL_W-1:0] drn_ctl_d = {
    drn_ld_slot_d,
    drn_ld_row_d,
    drn_ret_last_d,
    drn_ret_slot_d,
    drn_open_cnt_d,
    drn_live_cnt_d,
    drn_hol_fire,
    drn_hol_slot_d,
    drn_hol_row_d,
    drn_wait_cnt_d,
    drn_fifo_err_d,
    drn_fifo_err_slot_d,
    drn_fifo_err_row_d,
    drn_state_err_d,
    drn_exp_slot_d,
    drn_exp_row_d,
    drn_flag_acc_d,
    chk_harr_valid,
    drn_valid_a1,
    drn_fail_a1_d,
    drn_fail_a1,
    drn_rec_det_d,
    drn_rec_type_d,
    drn_wptr_d,
    drn_rptr_d,
    drn_ram_cnt_d,
    drn_rd_valid_d,
    drn_out_valid_d,
    drn_ret_poison_acc_d,
    drn_cred_d
  };

  // All three copies load the value computed from the vote, so an upset in one
  // copy is repaired at the next edge and reported once. The keep attribute
  // stops synthesis from merging the copies, which have the same input.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_ctl_a_q <= CTL_RESET;
      drn_ctl_b_q <= CTL_RESET;
      drn_ctl_c_q <= CTL_RESET;
    end else begin
      drn_ctl_a_q <= drn_ctl_d;
      drn_ctl_b_q <= drn_ctl_d;
      drn_ctl_c_q <= drn_ctl_d;
    end
  end

  // Outputs
  assign drn_cred_avail = drn_cred;
  assign drn_rec_det = drn_rec_det_q;
  assign drn_rec_type = drn_rec_type_q;
  assign drn_exp_slot = drn_exp_slot_q;
  assign drn_exp_row = drn_exp_row_q;

  assign m_r_tvalid = drn_out_valid;
  assign m_r_tlast = drn_out_meta[OUT_LAST];

  generate
    if (DATA_W < ERM_R_W) begin : g_r_pad
      assign m_r_tdata = {{(ERM_R_W - DATA_W) {1'b0}}, drn_out_data};
      assign m_r_tuser = {
        {(R_PAR_W - PAR_W) {1'b0}}, drn_out_dpar, drn_out_upar, drn_out_meta[ERM_RU_META_W-1:0]
      };
    end else begin : g_r_full
      assign m_r_tdata = drn_out_data;
      assign m_r_tuser = {drn_out_dpar, drn_out_upar, drn_out_meta[ERM_RU_META_W-1:0]};
    end
  endgenerate

  assign drn_retire_valid = drn_out_take & drn_ret_last;
  assign drn_retire_slot = drn_ret_slot;
  assign drn_retire_poison = drn_out_poison | drn_ret_poison_acc;
  assign drn_retire_flags = drn_out_meta[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];

  assign drn_hol_err = drn_hol_err_q;
  assign drn_hol_slot = drn_hol_slot_q;
  assign drn_hol_row = drn_hol_row_q;

  assign drn_fifo_err = drn_fifo_err_q;
  assign drn_fifo_err_slot = drn_fifo_err_slot_q;
  assign drn_fifo_err_row = drn_fifo_err_row_q;

  assign drn_empty = ~drn_sb_busy & ~drn_valid_a1 & ~drn_valid_a2 & drn_ram_empty &
      ~drn_rd_valid & ~drn_out_valid;

endmodule

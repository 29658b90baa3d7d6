// Sequencer: command queue, credits and row issue. Commands are decoded at the
// queue head into a circular queue of ten slots whose records and fill
// pointers live in erm_seq_slots. Rows issue one per cycle in command order,
// in segments that alternate B banks, and a restart from the checker rewinds
// the issue pointer so that the failing row and everything after it issue
// again.
module erm_seq #(
    parameter integer VARIANT = 0
) (
    input wire clk,
    input wire rst_n,

    // Command stream
    input  wire        seq_cmd_valid,
    output wire        seq_cmd_ready,
    input  wire [63:0] seq_cmd_data,
    input  wire        reg_enable,

    // Operand fill pointers
    output wire       seq_afill_valid,
    output wire [3:0] seq_afill_slot,
    output wire [7:0] seq_afill_tag,
    output wire [3:0] seq_afill_beats,
    input  wire       sbuf_adone,
    input  wire       sbuf_abad,
    output wire       seq_bfill_valid,
    output wire [3:0] seq_bfill_slot,
    output wire [7:0] seq_bfill_tag,
    output wire [3:0] seq_bfill_beats,
    input  wire       sbuf_bdone,
    input  wire       sbuf_bbad,
    output wire       seq_cfill_valid,
    output wire [3:0] seq_cfill_slot,
    output wire [7:0] seq_cfill_tag,
    output wire [3:0] seq_cfill_beats,
    input  wire       sbuf_cdone,
    input  wire       sbuf_cbad,

    // Slot allocation notice
    output wire        seq_alloc_valid,
    output wire [ 3:0] seq_alloc_slot,
    output wire [ 3:0] seq_alloc_rows,
    output wire [ 7:0] seq_alloc_tag,
    output wire [79:0] seq_slot_tags,

    // Result credits
    input  wire [6:0] drn_cred_avail,
    output wire       seq_cred_take,
    output wire [3:0] seq_cred_num,

    // Issue, cycle t0
    output wire       seq_iss_valid,
    output wire [3:0] seq_iss_slot,
    output wire [2:0] seq_iss_row,
    output wire [7:0] seq_iss_isn,
    output wire       seq_iss_poison,
    output wire       seq_iss_czero,

    // Row sideband at stage 0, cycle t0 + 2
    output wire [33:0] seq_sb,

    // Restart
    input wire       chk_restart_valid,
    input wire [3:0] chk_restart_slot,
    input wire [2:0] chk_restart_row,
    input wire       chk_restart_poison,

    // Next row to issue, for the checker
    output wire       seq_next_valid,
    output wire [3:0] seq_next_slot,
    output wire [2:0] seq_next_row,

    // Retire
    input wire       drn_retire_valid,
    input wire [3:0] drn_retire_slot,

    // Status
    output wire       seq_idle,
    output wire [3:0] seq_slots_used,
    output wire       seq_illegal_evt,
    output wire       seq_state_err,
    output wire       seq_vote_fix
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NSLOT = ERM_SLOTS;
  localparam integer SW = ERM_SLOT_W;
  localparam integer B_BEATS = (VARIANT == ERM_VARIANT_DP) ? ERM_B_BEATS_DP : ERM_B_BEATS_LP;

  // Command queue
  localparam integer CQ_AW = 2;
  localparam integer CQ_CNT_W = 3;

  // Tag, rep and C = 0 of a queued command, kept with the voted control state
  localparam integer KEY_REP_LSB = 0;
  localparam integer KEY_CZERO = KEY_REP_LSB + ERM_CMD_REP_W;
  localparam integer KEY_TAG_LSB = KEY_CZERO + 1;
  localparam integer CQ_KEY_W = KEY_TAG_LSB + ERM_TAG_W;
  localparam integer CQ_KEYS_W = ERM_CMDQ_DEPTH * CQ_KEY_W;
  localparam integer CQ_REST_W = ERM_CMD_W - CQ_KEY_W;
  localparam [ERM_CMD_W-1:0] CQ_KEY_MASK =
      ({{(ERM_CMD_W - ERM_TAG_W) {1'b0}}, {ERM_TAG_W{1'b1}}} << ERM_CMD_TAG_LSB) |
      ({{(ERM_CMD_W - 1) {1'b0}}, 1'b1} << ERM_CMD_CZERO_BIT) |
      ({{(ERM_CMD_W - ERM_CMD_REP_W) {1'b0}}, {ERM_CMD_REP_W{1'b1}}} << ERM_CMD_REP_LSB);

  // Modes of a slot in sideband order
  localparam integer MODE_FMT_LSB = 0;
  localparam integer MODE_INFLUSH = 4;
  localparam integer MODE_OUTFLUSH = 5;
  localparam integer MODE_ASIGNED = 6;
  localparam integer MODE_BSIGNED = 7;
  localparam integer MODE_W = 8;

  // Row fields of the sideband, bits 26:0
  localparam integer SB_ROWF_W = ERM_SB_PRE_VALID;

  localparam [SW-1:0] LAST_SLOT = NSLOT[SW-1:0] - 1'b1;

  function [SW-1:0] slot_inc;
    input [SW-1:0] slot;
    begin
      slot_inc = (slot == LAST_SLOT) ? {SW{1'b0}} : slot + 1'b1;
    end
  endfunction

  // Split of a command into its key and the other bits, and back
  function [CQ_KEY_W-1:0] cmd_key;
    input [ERM_CMD_W-1:0] cmd;
    begin
      cmd_key[KEY_REP_LSB+:ERM_CMD_REP_W] = cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W];
      cmd_key[KEY_CZERO] = cmd[ERM_CMD_CZERO_BIT];
      cmd_key[KEY_TAG_LSB+:ERM_TAG_W] = cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];
    end
  endfunction

  function [CQ_REST_W-1:0] cmd_rest;
    input [ERM_CMD_W-1:0] cmd;
    integer bit_idx;
    integer rest_idx;
    begin
      cmd_rest = {CQ_REST_W{1'b0}};
      rest_idx = 0;
      for (bit_idx = 0; bit_idx < ERM_CMD_W; bit_idx = bit_idx + 1) begin
        if (!CQ_KEY_MASK[bit_idx]) begin
          cmd_rest[rest_idx] = cmd[bit_idx];
          rest_idx = rest_idx + 1;
        end
      end
    end
  endfunction

  function [ERM_CMD_W-1:0] cmd_join;
    input [CQ_REST_W-1:0] rest;
    input [CQ_KEY_W-1:0] key;
    integer bit_idx;
    integer rest_idx;
    begin
      cmd_join = {ERM_CMD_W{1'b0}};
      rest_idx = 0;
      for (bit_idx = 0; bit_idx < ERM_CMD_W; bit_idx = bit_idx + 1) begin
        if (!CQ_KEY_MASK[bit_idx]) begin
          cmd_join[bit_idx] = rest[rest_idx];
          rest_idx = rest_idx + 1;
        end
      end
      cmd_join[ERM_CMD_REP_LSB+:ERM_CMD_REP_W] = key[KEY_REP_LSB+:ERM_CMD_REP_W];
      cmd_join[ERM_CMD_CZERO_BIT] = key[KEY_CZERO];
      cmd_join[ERM_CMD_TAG_LSB+:ERM_TAG_W] = key[KEY_TAG_LSB+:ERM_TAG_W];
    end
  endfunction

  // Out of reset flag
  reg seq_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_up_q <= 1'b0;
    end else begin
      seq_up_q <= 1'b1;
    end
  end

  // Triplicated control state, voted values under the usual register names
  wire [CQ_KEYS_W-1:0] cq_key_q;
  wire [CQ_AW-1:0] cq_wr_q;
  wire [CQ_AW-1:0] cq_rd_q;
  wire [CQ_CNT_W-1:0] cq_cnt_q;
  wire [SW-1:0] sl_head_q;
  wire [SW-1:0] sl_tail_q;
  wire [SW-1:0] sl_used_q;
  wire [NSLOT-1:0] sl_use_q;
  wire afill_valid_q;
  wire [SW-1:0] afill_slot_q;
  wire [ERM_TAG_W-1:0] afill_tag_q;
  wire [3:0] afill_beats_q;
  wire bfill_valid_q;
  wire [SW-1:0] bfill_slot_q;
  wire [ERM_TAG_W-1:0] bfill_tag_q;
  wire cfill_valid_q;
  wire [SW-1:0] cfill_slot_q;
  wire [ERM_TAG_W-1:0] cfill_tag_q;
  wire [3:0] cfill_beats_q;
  wire alloc_valid_q;
  wire [SW-1:0] alloc_slot_q;
  wire [3:0] alloc_rows_q;
  wire [ERM_TAG_W-1:0] alloc_tag_q;
  wire [SW-1:0] is_slot_q;
  wire [ERM_ROW_W-1:0] is_row_q;
  wire is_open_q;
  wire [ERM_ROW_W-1:0] is_gap_q;
  wire [ERM_ISN_W-1:0] is_isn_q;
  wire [SW-1:0] is_age_q;
  wire iss_valid_q;
  wire [SW-1:0] iss_slot_q;
  wire [ERM_ROW_W-1:0] iss_row_q;
  wire [ERM_ISN_W-1:0] iss_isn_q;
  wire iss_poison_q;
  wire iss_czero_q;
  wire iss_bsel_q;
  wire iss_first_q;
  wire iss_last_q;
  wire cred_take_q;
  wire [3:0] cred_num_q;
  wire is_bank_q;

  localparam integer CTL_CQ_W = CQ_KEYS_W + 2 * CQ_AW + CQ_CNT_W;
  localparam integer CTL_SL_W = 3 * SW + NSLOT;
  localparam integer CTL_FILL_W = 3 * (1 + SW + ERM_TAG_W) + 2 * 4;
  localparam integer CTL_ALLOC_W = 1 + SW + 4 + ERM_TAG_W;
  localparam integer CTL_IS_W = 2 * SW + 2 * ERM_ROW_W + 1 + ERM_ISN_W;
  localparam integer CTL_ISS_W = 1 + SW + ERM_ROW_W + ERM_ISN_W + 5;
  localparam integer CTL_CRED_W = 1 + 4;
  localparam integer CTL_W = CTL_CQ_W + CTL_SL_W + CTL_FILL_W + CTL_ALLOC_W + CTL_IS_W +
      CTL_ISS_W + CTL_CRED_W + 1;

  // The bank bit is the lowest bit and the only one that resets to 1
  localparam [CTL_W-1:0] CTL_RESET = {{(CTL_W - 1) {1'b0}}, 1'b1};

  reg [CTL_W-1:0] ctl_a_q;
  reg [CTL_W-1:0] ctl_b_q;
  reg [CTL_W-1:0] ctl_c_q;

  wire [CTL_W-1:0] ctl_q = (ctl_a_q & ctl_b_q) | (ctl_a_q & ctl_c_q) | (ctl_b_q & ctl_c_q);
  wire ctl_err = |((ctl_a_q ^ ctl_b_q) | (ctl_a_q ^ ctl_c_q));

  assign {
    cq_key_q,
    cq_wr_q,
    cq_rd_q,
    cq_cnt_q,
    sl_head_q,
    sl_tail_q,
    sl_used_q,
    sl_use_q,
    afill_valid_q,
    afill_slot_q,
    afill_tag_q,
    afill_beats_q,
    bfill_valid_q,
    bfill_slot_q,
    bfill_tag_q,
    cfill_valid_q,
    cfill_slot_q,
    cfill_tag_q,
    cfill_beats_q,
    alloc_valid_q,
    alloc_slot_q,
    alloc_rows_q,
    alloc_tag_q,
    is_slot_q,
    is_row_q,
    is_open_q,
    is_gap_q,
    is_isn_q,
    is_age_q,
    iss_valid_q,
    iss_slot_q,
    iss_row_q,
    iss_isn_q,
    iss_poison_q,
    iss_czero_q,
    iss_bsel_q,
    iss_first_q,
    iss_last_q,
    cred_take_q,
    cred_num_q,
    is_bank_q
  } = ctl_q;

  // Command queue. The key (tag, rep, C = 0) steers the operand ports and the
  // row count, and poison cannot make up for a wrong one, so it is voted with
  // the control state. The other bits keep a parity that only poisons.
  reg [CQ_REST_W-1:0] cq_data_q[0:ERM_CMDQ_DEPTH-1];
  reg [ERM_CMDQ_DEPTH-1:0] cq_par_q;
  wire [CQ_REST_W-1:0] cq_in_rest = cmd_rest(seq_cmd_data);
  wire [CQ_KEY_W-1:0] cq_in_key = cmd_key(seq_cmd_data);

  wire cq_full = (cq_cnt_q == ERM_CMDQ_DEPTH[CQ_CNT_W-1:0]);
  wire cq_empty = (cq_cnt_q == {CQ_CNT_W{1'b0}});
  wire cq_push = seq_cmd_valid && seq_cmd_ready;
  wire cq_pop;

  assign seq_cmd_ready = seq_up_q && reg_enable && !cq_full;

  integer cq_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cq_i = 0; cq_i < ERM_CMDQ_DEPTH; cq_i = cq_i + 1) begin
        cq_data_q[cq_i] <= {CQ_REST_W{1'b0}};
      end
      cq_par_q <= {ERM_CMDQ_DEPTH{1'b0}};
    end else if (cq_push) begin
      cq_data_q[cq_wr_q] <= cq_in_rest;
      cq_par_q[cq_wr_q]  <= ^cq_in_rest;
    end
  end

  wire [CQ_KEYS_W-1:0] cq_key_d;
  wire [ CQ_KEY_W-1:0] cq_key_at[0:ERM_CMDQ_DEPTH-1];

  genvar gq;
  generate
    for (gq = 0; gq < ERM_CMDQ_DEPTH; gq = gq + 1) begin : g_cq_key
      wire push_here = cq_push && (cq_wr_q == gq);
      assign cq_key_at[gq] = cq_key_q[gq*CQ_KEY_W+:CQ_KEY_W];
      assign cq_key_d[gq*CQ_KEY_W+:CQ_KEY_W] = push_here ? cq_in_key : cq_key_at[gq];
    end
  endgenerate

  wire [CQ_AW-1:0] cq_wr_d = cq_push ? cq_wr_q + 1'b1 : cq_wr_q;
  wire [CQ_AW-1:0] cq_rd_d = cq_pop ? cq_rd_q + 1'b1 : cq_rd_q;
  reg [CQ_CNT_W-1:0] cq_cnt_d;

  always @* begin
    if (cq_push && !cq_pop) begin
      cq_cnt_d = cq_cnt_q + 1'b1;
    end else if (!cq_push && cq_pop) begin
      cq_cnt_d = cq_cnt_q - 1'b1;
    end else begin
      cq_cnt_d = cq_cnt_q;
    end
  end

  // Decode at the queue head
  wire [CQ_REST_W-1:0] dec_rest = cq_data_q[cq_rd_q];
  wire [ERM_CMD_W-1:0] dec_cmd = cmd_join(dec_rest, cq_key_at[cq_rd_q]);
  wire dec_par_err = ^{dec_rest, cq_par_q[cq_rd_q]};
  wire [ERM_CMD_FMT_W-1:0] dec_fmt = dec_cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  wire dec_fmt_ok = (VARIANT == ERM_VARIANT_DP) ?
      (dec_fmt == ERM_FMT_FP64 || dec_fmt == ERM_FMT_FP32) : (dec_fmt <= ERM_FMT_INT8);
  wire dec_illegal = |(dec_cmd & ERM_CMD_RSVD_MASK) || !dec_fmt_ok;
  wire dec_czero = dec_cmd[ERM_CMD_CZERO_BIT];

  wire [MODE_W-1:0] dec_mode;
  assign dec_mode[MODE_FMT_LSB+:ERM_CMD_FMT_W] = dec_fmt;
  assign dec_mode[MODE_INFLUSH] = dec_cmd[ERM_CMD_INFLUSH_BIT];
  assign dec_mode[MODE_OUTFLUSH] = dec_cmd[ERM_CMD_OUTFLUSH_BIT];
  assign dec_mode[MODE_ASIGNED] = dec_cmd[ERM_CMD_ASIGNED_BIT];
  assign dec_mode[MODE_BSIGNED] = dec_cmd[ERM_CMD_BSIGNED_BIT];
  wire [ERM_ROW_W-1:0] dec_rep = dec_cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W];
  wire [ERM_TAG_W-1:0] dec_tag = dec_cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];

  // Slot queue
  wire alloc_fire = !cq_empty && !sl_use_q[sl_tail_q];
  wire retire_fire = drn_retire_valid;
  assign cq_pop = alloc_fire;

  wire [SW-1:0] sl_tail_d = alloc_fire ? slot_inc(sl_tail_q) : sl_tail_q;
  wire [SW-1:0] sl_head_d = retire_fire ? slot_inc(sl_head_q) : sl_head_q;
  reg [SW-1:0] sl_used_d;
  wire [NSLOT-1:0] sl_use_d;

  always @* begin
    if (alloc_fire && !retire_fire) begin
      sl_used_d = sl_used_q + 1'b1;
    end else if (!alloc_fire && retire_fire) begin
      sl_used_d = sl_used_q - 1'b1;
    end else begin
      sl_used_d = sl_used_q;
    end
  end

  // Slot records and fill pointers
  wire [NSLOT*ERM_TAG_W-1:0] rec_tags;
  wire [NSLOT*MODE_W-1:0] rec_modes;
  wire [NSLOT*ERM_ROW_W-1:0] rec_reps;
  wire [NSLOT-1:0] rec_czero;
  wire [NSLOT-1:0] rec_poison;
  wire [NSLOT-1:0] rec_ready;
  wire [NSLOT-1:0] rec_cred;
  wire [SW:0] a_pick;
  wire [ERM_TAG_W-1:0] a_tag;
  wire [3:0] a_beats;
  wire [SW:0] b_pick;
  wire [ERM_TAG_W-1:0] b_tag;
  wire [SW:0] c_pick;
  wire [ERM_TAG_W-1:0] c_tag;
  wire [3:0] c_beats;
  wire rec_vote_err;

  wire iss_take;
  wire [SW-1:0] iss_cur_slot;

  wire [MODE_W-1:0] rec_mode[0:NSLOT-1];
  wire [ERM_ROW_W-1:0] rec_rep[0:NSLOT-1];

  genvar gs;
  generate
    for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_slot
      wire alloc_here = alloc_fire && (sl_tail_q == gs);
      wire retire_here = retire_fire && (drn_retire_slot == gs);
      assign sl_use_d[gs] = alloc_here || (sl_use_q[gs] && !retire_here);
      assign rec_mode[gs] = rec_modes[gs*MODE_W+:MODE_W];
      assign rec_rep[gs]  = rec_reps[gs*ERM_ROW_W+:ERM_ROW_W];
    end
  endgenerate

  erm_seq_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .slt_alloc      (alloc_fire),
      .slt_tail       (sl_tail_q),
      .slt_head       (sl_head_q),
      .slt_use        (sl_use_q),
      .slt_new_mode   (dec_mode),
      .slt_new_rep    (dec_rep),
      .slt_new_czero  (dec_czero),
      .slt_new_tag    (dec_tag),
      .slt_new_poison (dec_illegal || dec_par_err),
      .slt_a_done     (sbuf_adone && afill_valid_q),
      .slt_a_bad      (sbuf_abad && afill_valid_q),
      .slt_a_slot     (afill_slot_q),
      .slt_b_done     (sbuf_bdone && bfill_valid_q),
      .slt_b_bad      (sbuf_bbad && bfill_valid_q),
      .slt_b_slot     (bfill_slot_q),
      .slt_c_done     (sbuf_cdone && cfill_valid_q),
      .slt_c_bad      (sbuf_cbad && cfill_valid_q),
      .slt_c_slot     (cfill_slot_q),
      .slt_poison_set (chk_restart_valid && chk_restart_poison),
      .slt_poison_slot(chk_restart_slot),
      .slt_cred_set   (iss_take),
      .slt_cred_slot  (iss_cur_slot),
      .slt_tags       (rec_tags),
      .slt_modes      (rec_modes),
      .slt_reps       (rec_reps),
      .slt_czero      (rec_czero),
      .slt_poison     (rec_poison),
      .slt_ready      (rec_ready),
      .slt_cred       (rec_cred),
      .slt_a_pick     (a_pick),
      .slt_a_tag      (a_tag),
      .slt_a_beats    (a_beats),
      .slt_b_pick     (b_pick),
      .slt_b_tag      (b_tag),
      .slt_c_pick     (c_pick),
      .slt_c_tag      (c_tag),
      .slt_c_beats    (c_beats),
      .slt_vote_err   (rec_vote_err)
  );

  assign seq_slot_tags   = rec_tags;

  assign seq_afill_valid = afill_valid_q;
  assign seq_afill_slot  = afill_slot_q;
  assign seq_afill_tag   = afill_tag_q;
  assign seq_afill_beats = afill_beats_q;
  assign seq_bfill_valid = bfill_valid_q;
  assign seq_bfill_slot  = bfill_slot_q;
  assign seq_bfill_tag   = bfill_tag_q;
  assign seq_bfill_beats = B_BEATS[3:0];
  assign seq_cfill_valid = cfill_valid_q;
  assign seq_cfill_slot  = cfill_slot_q;
  assign seq_cfill_tag   = cfill_tag_q;
  assign seq_cfill_beats = cfill_beats_q;

  // Allocation notice and events
  wire [SW-1:0] alloc_slot_d = alloc_fire ? sl_tail_q : alloc_slot_q;
  wire [3:0] alloc_rows_d = alloc_fire ? {1'b0, dec_rep} + 4'd1 : alloc_rows_q;
  wire [ERM_TAG_W-1:0] alloc_tag_d = alloc_fire ? dec_tag : alloc_tag_q;

  // A command that fails its parity is a control-state error, and its decode
  // is not trusted, so it never reports an illegal command as well
  reg illegal_evt_q;
  reg state_err_q;
  reg vote_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_evt_q <= 1'b0;
      state_err_q   <= 1'b0;
      vote_fix_q    <= 1'b0;
    end else begin
      illegal_evt_q <= alloc_fire && dec_illegal && !dec_par_err;
      state_err_q   <= alloc_fire && dec_par_err;
      vote_fix_q    <= ctl_err || rec_vote_err;
    end
  end

  assign seq_alloc_valid = alloc_valid_q;
  assign seq_alloc_slot = alloc_slot_q;
  assign seq_alloc_rows = alloc_rows_q;
  assign seq_alloc_tag = alloc_tag_q;
  assign seq_illegal_evt = illegal_evt_q;
  assign seq_state_err = state_err_q;
  assign seq_vote_fix = vote_fix_q;
  assign seq_idle = cq_empty && (sl_used_q == {SW{1'b0}});
  assign seq_slots_used = sl_used_q;

  // Issue decision for the next cycle, a restart overrides the pointer
  wire rs_valid = chk_restart_valid;
  assign iss_cur_slot = rs_valid ? chk_restart_slot : is_slot_q;
  wire [ERM_ROW_W-1:0] cur_row = rs_valid ? chk_restart_row : is_row_q;
  wire cur_open = is_open_q && !rs_valid;
  wire [MODE_W-1:0] cur_mode = rec_mode[iss_cur_slot];
  wire [ERM_ROW_W-1:0] cur_rep = rec_rep[iss_cur_slot];
  wire [3:0] cur_rows = {1'b0, cur_rep} + 4'd1;
  wire cur_last = (cur_row == cur_rep);
  wire cur_cred = rec_cred[iss_cur_slot];

  // The pointer counts slots from the oldest one. With all ten slots in use
  // and issued it wraps onto the oldest slot, which must not issue again.
  localparam [SW-1:0] SLOT_COUNT = NSLOT[SW-1:0];
  wire [SW-1:0] rs_dist = chk_restart_slot - sl_head_q;
  wire [SW-1:0] rs_age = (chk_restart_slot < sl_head_q) ? rs_dist + SLOT_COUNT : rs_dist;
  wire [SW-1:0] cur_age = rs_valid ? rs_age : is_age_q;
  wire cur_pending = (cur_age != sl_used_q);

  // Credits taken in this cycle are not yet in drn_cred_avail
  wire cred_ok = cur_cred || (!cred_take_q && drn_cred_avail >= {3'b000, cur_rows});
  wire seg_bank = !is_bank_q;
  wire bank_free = !(iss_valid_q && iss_bsel_q == seg_bank);
  wire start_ok = rs_valid || (is_gap_q == {ERM_ROW_W{1'b0}} && bank_free);
  wire cur_ready = cur_pending && rec_ready[iss_cur_slot] && cred_ok;
  wire present = cur_open || (cur_ready && start_ok);
  wire new_seg = present && !cur_open;
  assign iss_take = new_seg && !cur_cred;

  // Rule 2 spacing, a new segment waits max(rows, B_LOAD) cycles
  localparam [ERM_ROW_W-1:0] LOAD_WAIT = ERM_B_LOAD[ERM_ROW_W-1:0] - 1'b1;
  wire [ERM_ROW_W-1:0] seg_left = cur_rep - cur_row;
  wire [ERM_ROW_W-1:0] seg_wait = (seg_left > LOAD_WAIT) ? seg_left : LOAD_WAIT;

  // Next issue state
  reg [SW-1:0] is_slot_d;
  reg [ERM_ROW_W-1:0] is_row_d;
  reg is_open_d;
  reg is_bank_d;
  reg [ERM_ROW_W-1:0] is_gap_d;
  reg [ERM_ISN_W-1:0] is_isn_d;
  reg [SW-1:0] iss_slot_d;
  reg [ERM_ROW_W-1:0] iss_row_d;
  reg [ERM_ISN_W-1:0] iss_isn_d;
  reg iss_poison_d;
  reg iss_czero_d;
  reg iss_bsel_d;
  reg iss_first_d;
  reg iss_last_d;

  wire [SW-1:0] is_age_d = cur_age + {{(SW - 1) {1'b0}}, present && cur_last} -
      {{(SW - 1) {1'b0}}, retire_fire};
  wire [3:0] cred_num_d = iss_take ? cur_rows : 4'd0;

  always @* begin
    is_bank_d = is_bank_q;
    is_gap_d  = is_gap_q;
    if (new_seg) begin
      is_bank_d = seg_bank;
      is_gap_d  = seg_wait;
    end else if (is_gap_q != {ERM_ROW_W{1'b0}}) begin
      is_gap_d = is_gap_q - 1'b1;
    end

    if (present) begin
      iss_slot_d = iss_cur_slot;
      iss_row_d = cur_row;
      iss_isn_d = is_isn_q;
      iss_poison_d = rec_poison[iss_cur_slot] || (rs_valid && chk_restart_poison);
      iss_czero_d = rec_czero[iss_cur_slot];
      iss_bsel_d = new_seg ? seg_bank : is_bank_q;
      iss_first_d = (cur_row == {ERM_ROW_W{1'b0}});
      iss_last_d = cur_last;
      is_isn_d = is_isn_q + 1'b1;
      if (cur_last) begin
        is_slot_d = slot_inc(iss_cur_slot);
        is_row_d  = {ERM_ROW_W{1'b0}};
        is_open_d = 1'b0;
      end else begin
        is_slot_d = iss_cur_slot;
        is_row_d  = cur_row + 1'b1;
        is_open_d = 1'b1;
      end
    end else begin
      iss_slot_d = {SW{1'b0}};
      iss_row_d = {ERM_ROW_W{1'b0}};
      iss_isn_d = {ERM_ISN_W{1'b0}};
      iss_poison_d = 1'b0;
      iss_czero_d = 1'b0;
      iss_bsel_d = 1'b0;
      iss_first_d = 1'b0;
      iss_last_d = 1'b0;
      is_isn_d = is_isn_q;
      is_slot_d = iss_cur_slot;
      is_row_d = cur_row;
      is_open_d = cur_open;
    end
  end

  // Modes of the issued row, covered by the sideband parity
  reg [MODE_W-1:0] iss_mode_q;
  reg iss_mpar_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_mode_q <= {MODE_W{1'b0}};
      iss_mpar_q <= 1'b0;
    end else if (present) begin
      iss_mode_q <= cur_mode;
      iss_mpar_q <= ^cur_mode;
    end else begin
      iss_mode_q <= {MODE_W{1'b0}};
      iss_mpar_q <= 1'b0;
    end
  end

  assign seq_iss_valid  = iss_valid_q;
  assign seq_iss_slot   = iss_slot_q;
  assign seq_iss_row    = iss_row_q;
  assign seq_iss_isn    = iss_isn_q;
  assign seq_iss_poison = iss_poison_q;
  assign seq_iss_czero  = iss_czero_q;
  assign seq_cred_take  = cred_take_q;
  assign seq_cred_num   = cred_num_q;

  // The pointer names a row not yet issued unless a segment is open, a row is
  // presented, or all ten slots are issued and the pointer has wrapped
  assign seq_next_valid = !is_open_q && !iss_valid_q && (is_age_q != SLOT_COUNT);
  assign seq_next_slot  = is_slot_q;
  assign seq_next_row   = is_row_q;

  // Control state registers. All three copies load the value computed from
  // the vote in every cycle, so an upset in one copy is repaired at the next
  // edge and reported once.
  wire [CTL_W-1:0] ctl_d = {
    cq_key_d,
    cq_wr_d,
    cq_rd_d,
    cq_cnt_d,
    sl_head_d,
    sl_tail_d,
    sl_used_d,
    sl_use_d,
    a_pick[SW],
    a_pick[SW-1:0],
    a_tag,
    a_beats,
    b_pick[SW],
    b_pick[SW-1:0],
    b_tag,
    c_pick[SW],
    c_pick[SW-1:0],
    c_tag,
    c_beats,
    alloc_fire,
    alloc_slot_d,
    alloc_rows_d,
    alloc_tag_d,
    is_slot_d,
    is_row_d,
    is_open_d,
    is_gap_d,
    is_isn_d,
    is_age_d,
    present,
    iss_slot_d,
    iss_row_d,
    iss_isn_d,
    iss_poison_d,
    iss_czero_d,
    iss_bsel_d,
    iss_first_d,
    iss_last_d,
    iss_take,
    cred_num_d,
    is_bank_d
  };

  // The keep attribute stops synthesis from merging the three copies into
  // one, which it does for identical registers with the same input.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_a_q <= CTL_RESET;
      ctl_b_q <= CTL_RESET;
      ctl_c_q <= CTL_RESET;
    end else begin
      ctl_a_q <= ctl_d;
      ctl_b_q <= ctl_d;
      ctl_c_q <= ctl_d;
    end
  end

  // Sideband: row fields two cycles after issue, preload mark with the
  // segment's first row
  wire [SB_ROWF_W-1:0] iss_rowf;
  assign iss_rowf[ERM_SB_VALID] = iss_valid_q;
  assign iss_rowf[ERM_SB_SLOT_LSB+:SW] = iss_slot_q;
  assign iss_rowf[ERM_SB_ROW_LSB+:ERM_ROW_W] = iss_row_q;
  assign iss_rowf[ERM_SB_ISN_LSB+:ERM_ISN_W] = iss_isn_q;
  assign iss_rowf[ERM_SB_FMT_LSB+:MODE_W] = iss_mode_q;
  assign iss_rowf[ERM_SB_BSEL] = iss_bsel_q;
  assign iss_rowf[ERM_SB_FIRST] = iss_first_q;
  assign iss_rowf[ERM_SB_LAST] = iss_last_q;

  wire [ERM_SB_W-1:ERM_SB_PRE_VALID] pre_next;
  assign pre_next[ERM_SB_PRE_VALID] = new_seg;
  assign pre_next[ERM_SB_PRE_SLOT_LSB+:SW] = new_seg ? iss_cur_slot : {SW{1'b0}};
  assign pre_next[ERM_SB_PRE_BANK] = new_seg && seg_bank;
  assign pre_next[ERM_SB_PAR] = 1'b0;

  reg [SB_ROWF_W-1:0] sb_d1_q;
  reg sb_d1_par_q;
  reg [ERM_SB_W-1:0] sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_d1_q <= {SB_ROWF_W{1'b0}};
      sb_d1_par_q <= 1'b0;
      sb_q <= {ERM_SB_W{1'b0}};
    end else begin
      sb_d1_q <= iss_rowf;
      sb_d1_par_q <= iss_mpar_q ^ (^{
        iss_valid_q, iss_slot_q, iss_row_q, iss_isn_q, iss_bsel_q, iss_first_q, iss_last_q
      });
      sb_q <= {sb_d1_par_q ^ (^pre_next), pre_next[ERM_SB_PAR-1:ERM_SB_PRE_VALID], sb_d1_q};
    end
  end

  assign seq_sb = sb_q;

endmodule

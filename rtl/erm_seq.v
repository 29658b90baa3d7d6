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
    output wire       seq_bfill_bt,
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
    output wire [51:0] seq_sb,

    // Restart
    input wire       chk_restart_valid,
    input wire [3:0] chk_restart_slot,
    input wire [2:0] chk_restart_row,
    input wire       chk_restart_poison,

    // Next row to issue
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

  // Slot modes, sideband order. Stochastic rounding, its seed and block
  // scaling follow in the LP build only, so the DP slot records and issue
  // registers lack them.
  localparam integer MODE_FMT_LSB = 0;
  localparam integer MODE_INFLUSH = 4;
  localparam integer MODE_OUTFLUSH = 5;
  localparam integer MODE_ASIGNED = 6;
  localparam integer MODE_BSIGNED = 7;
  localparam integer MODE_SR = 8;
  localparam integer MODE_SEED_LSB = 9;
  localparam integer MODE_MX = MODE_SEED_LSB + ERM_CMD_SEED_W;
  localparam integer MODE_BASE_W = MODE_SR;
  localparam integer ROUND_W = ERM_SB_PAR - ERM_SB_SR;
  localparam integer MODE_W = (VARIANT == ERM_VARIANT_DP) ? MODE_BASE_W : MODE_BASE_W + ROUND_W;

  // Row fields of the sideband, bits 26:0, then sr, seed and mx in the LP build
  localparam integer SB_ROWF_W = ERM_SB_PRE_VALID;
  localparam integer SB_T1_W = SB_ROWF_W + MODE_W - MODE_BASE_W;

  // Reserved command bits and formats of this build
  localparam [ERM_CMD_W-1:0] RSVD_MASK =
      (VARIANT == ERM_VARIANT_DP) ? ERM_CMD_RSVD_MASK_DP : ERM_CMD_RSVD_MASK_LP;

  localparam [SW-1:0] LAST_SLOT = NSLOT[SW-1:0] - 1'b1;

  function [SW-1:0] slot_inc;
    input [SW-1:0] slot;
    begin
      slot_inc = (slot == LAST_SLOT) ? {SW{1'b0}} : slot + 1'b1;
    end
  endfunction

  // Command key split and join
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
  wire [CQ_KEYS_W-1:0] seq_cq_key_q;
  wire [CQ_AW-1:0] seq_cq_wr_q;
  wire [CQ_AW-1:0] seq_cq_rd_q;
  wire [CQ_CNT_W-1:0] seq_cq_cnt_q;
  wire [SW-1:0] seq_sl_head_q;
  wire [SW-1:0] seq_sl_tail_q;
  wire [SW-1:0] seq_sl_used_q;
  wire [NSLOT-1:0] seq_sl_use_q;
  wire seq_afill_valid_q;
  wire [SW-1:0] seq_afill_slot_q;
  wire [ERM_TAG_W-1:0] seq_afill_tag_q;
  wire [3:0] seq_afill_beats_q;
  wire seq_bfill_valid_q;
  wire [SW-1:0] seq_bfill_slot_q;
  wire [ERM_TAG_W-1:0] seq_bfill_tag_q;
  wire seq_cfill_valid_q;
  wire [SW-1:0] seq_cfill_slot_q;
  wire [ERM_TAG_W-1:0] seq_cfill_tag_q;
  wire [3:0] seq_cfill_beats_q;
  wire seq_alloc_valid_q;
  wire [SW-1:0] seq_alloc_slot_q;
  wire [3:0] seq_alloc_rows_q;
  wire [ERM_TAG_W-1:0] seq_alloc_tag_q;
  wire [SW-1:0] seq_is_slot_q;
  wire [ERM_ROW_W-1:0] seq_is_row_q;
  wire seq_is_open_q;
  wire [ERM_ROW_W-1:0] seq_is_gap_q;
  wire [ERM_ISN_W-1:0] seq_is_isn_q;
  wire [SW-1:0] seq_is_age_q;
  wire seq_iss_valid_t0;
  wire [SW-1:0] seq_iss_slot_t0;
  wire [ERM_ROW_W-1:0] seq_iss_row_t0;
  wire [ERM_ISN_W-1:0] seq_iss_isn_t0;
  wire seq_iss_poison_t0;
  wire seq_iss_czero_t0;
  wire seq_iss_bsel_t0;
  wire seq_iss_first_t0;
  wire seq_iss_last_t0;
  wire seq_cred_take_q;
  wire [3:0] seq_cred_num_q;
  wire seq_is_bank_q;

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

  reg [CTL_W-1:0] seq_ctl_a_q;
  reg [CTL_W-1:0] seq_ctl_b_q;
  reg [CTL_W-1:0] seq_ctl_c_q;

  wire [CTL_W-1:0] seq_ctl_q = (seq_ctl_a_q & seq_ctl_b_q) | (seq_ctl_a_q & seq_ctl_c_q) | (seq_ctl_b_q & seq_ctl_c_q);
  wire seq_ctl_err = |((seq_ctl_a_q ^ seq_ctl_b_q) | (seq_ctl_a_q ^ seq_ctl_c_q));

  assign {
    seq_cq_key_q,
    seq_cq_wr_q,
    seq_cq_rd_q,
    seq_cq_cnt_q,
    seq_sl_head_q,
    seq_sl_tail_q,
    seq_sl_used_q,
    seq_sl_use_q,
    seq_afill_valid_q,
    seq_afill_slot_q,
    seq_afill_tag_q,
    seq_afill_beats_q,
    seq_bfill_valid_q,
    seq_bfill_slot_q,
    seq_bfill_tag_q,
    seq_cfill_valid_q,
    seq_cfill_slot_q,
    seq_cfill_tag_q,
    seq_cfill_beats_q,
    seq_alloc_valid_q,
    seq_alloc_slot_q,
    seq_alloc_rows_q,
    seq_alloc_tag_q,
    seq_is_slot_q,
    seq_is_row_q,
    seq_is_open_q,
    seq_is_gap_q,
    seq_is_isn_q,
    seq_is_age_q,
    seq_iss_valid_t0,
    seq_iss_slot_t0,
    seq_iss_row_t0,
    seq_iss_isn_t0,
    seq_iss_poison_t0,
    seq_iss_czero_t0,
    seq_iss_bsel_t0,
    seq_iss_first_t0,
    seq_iss_last_t0,
    seq_cred_take_q,
    seq_cred_num_q,
    seq_is_bank_q
  } = seq_ctl_q;

  // Command queue. The key (tag, rep, C = 0) steers the operand ports and the
  // row count, and poison cannot make up for a wrong one, so it is voted with
  // the control state. The other bits keep a parity that only poisons.
  reg [CQ_REST_W-1:0] seq_cq_data_q[0:ERM_CMDQ_DEPTH-1];
  reg [ERM_CMDQ_DEPTH-1:0] seq_cq_par_q;
  wire [CQ_REST_W-1:0] seq_cq_in_rest = cmd_rest(seq_cmd_data);
  wire [CQ_KEY_W-1:0] seq_cq_in_key = cmd_key(seq_cmd_data);

  wire seq_cq_full = (seq_cq_cnt_q == ERM_CMDQ_DEPTH[CQ_CNT_W-1:0]);
  wire seq_cq_empty = (seq_cq_cnt_q == {CQ_CNT_W{1'b0}});
  wire seq_cq_push = seq_cmd_valid && seq_cmd_ready;
  wire seq_cq_pop;

  assign seq_cmd_ready = seq_up_q && reg_enable && !seq_cq_full;

  integer cq_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cq_i = 0; cq_i < ERM_CMDQ_DEPTH; cq_i = cq_i + 1) begin
        seq_cq_data_q[cq_i] <= {CQ_REST_W{1'b0}};
      end
      seq_cq_par_q <= {ERM_CMDQ_DEPTH{1'b0}};
    end else if (seq_cq_push) begin
      seq_cq_data_q[seq_cq_wr_q] <= seq_cq_in_rest;
      seq_cq_par_q[seq_cq_wr_q]  <= ^seq_cq_in_rest;
    end
  end

  wire [CQ_KEYS_W-1:0] seq_cq_key_d;
  wire [ CQ_KEY_W-1:0] seq_cq_key_at[0:ERM_CMDQ_DEPTH-1];

  genvar gq;
  generate
    for (gq = 0; gq < ERM_CMDQ_DEPTH; gq = gq + 1) begin : g_cq_key
      wire seq_push_here = seq_cq_push && (seq_cq_wr_q == gq);
      assign seq_cq_key_at[gq] = seq_cq_key_q[gq*CQ_KEY_W+:CQ_KEY_W];
      assign seq_cq_key_d[gq*CQ_KEY_W+:CQ_KEY_W] = seq_push_here ? seq_cq_in_key : seq_cq_key_at[gq];
    end
  endgenerate

  wire [CQ_AW-1:0] seq_cq_wr_d = seq_cq_push ? seq_cq_wr_q + 1'b1 : seq_cq_wr_q;
  wire [CQ_AW-1:0] seq_cq_rd_d = seq_cq_pop ? seq_cq_rd_q + 1'b1 : seq_cq_rd_q;
  reg [CQ_CNT_W-1:0] seq_cq_cnt_d;

  always @* begin
    if (seq_cq_push && !seq_cq_pop) begin
      seq_cq_cnt_d = seq_cq_cnt_q + 1'b1;
    end else if (!seq_cq_push && seq_cq_pop) begin
      seq_cq_cnt_d = seq_cq_cnt_q - 1'b1;
    end else begin
      seq_cq_cnt_d = seq_cq_cnt_q;
    end
  end

  // Decode at the queue head
  wire [CQ_REST_W-1:0] seq_dec_rest = seq_cq_data_q[seq_cq_rd_q];
  wire [ERM_CMD_W-1:0] seq_dec_cmd = cmd_join(seq_dec_rest, seq_cq_key_at[seq_cq_rd_q]);
  wire seq_dec_par_err = ^{seq_dec_rest, seq_cq_par_q[seq_cq_rd_q]};
  wire [ERM_CMD_FMT_W-1:0] seq_dec_fmt = seq_dec_cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  wire seq_dec_fmt_lp = (seq_dec_fmt <= ERM_FMT_E2M3) || (seq_dec_fmt == ERM_FMT_E3M2);
  wire seq_dec_fmt_dp = (seq_dec_fmt == ERM_FMT_FP64) || (seq_dec_fmt == ERM_FMT_FP32);
  wire seq_dec_fmt_ok = (VARIANT == ERM_VARIANT_DP) ? seq_dec_fmt_dp : seq_dec_fmt_lp;
  wire seq_dec_czero = seq_dec_cmd[ERM_CMD_CZERO_BIT];
  wire seq_dec_bt = seq_dec_cmd[ERM_CMD_BT_BIT];

  // Block scaling has no BF16, FP16 or INT4 form. In the DP build mx is a
  // reserved bit and the mask catches it.
  wire seq_dec_mx = seq_dec_cmd[ERM_CMD_MX_BIT];
  wire seq_dec_mx_bad = (VARIANT != ERM_VARIANT_DP) && seq_dec_mx &&
      (seq_dec_fmt == ERM_FMT_BF16 || seq_dec_fmt == ERM_FMT_FP16 || seq_dec_fmt == ERM_FMT_INT4);
  wire seq_dec_illegal = |(seq_dec_cmd & RSVD_MASK) || !seq_dec_fmt_ok || seq_dec_mx_bad;

  wire [MODE_W-1:0] seq_dec_mode;
  assign seq_dec_mode[MODE_FMT_LSB+:ERM_CMD_FMT_W] = seq_dec_fmt;
  assign seq_dec_mode[MODE_INFLUSH] = seq_dec_cmd[ERM_CMD_INFLUSH_BIT];
  assign seq_dec_mode[MODE_OUTFLUSH] = seq_dec_cmd[ERM_CMD_OUTFLUSH_BIT];
  assign seq_dec_mode[MODE_ASIGNED] = seq_dec_cmd[ERM_CMD_ASIGNED_BIT];
  assign seq_dec_mode[MODE_BSIGNED] = seq_dec_cmd[ERM_CMD_BSIGNED_BIT];

  generate
    if (VARIANT != ERM_VARIANT_DP) begin : g_dec_round
      assign seq_dec_mode[MODE_SR] = seq_dec_cmd[ERM_CMD_SR_BIT];
      assign seq_dec_mode[MODE_SEED_LSB+:ERM_CMD_SEED_W] = seq_dec_cmd[ERM_CMD_SEED_LSB+:ERM_CMD_SEED_W];
      assign seq_dec_mode[MODE_MX] = seq_dec_mx;
    end
  endgenerate
  wire [ERM_ROW_W-1:0] seq_dec_rep = seq_dec_cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W];
  wire [ERM_TAG_W-1:0] seq_dec_tag = seq_dec_cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];

  // Slot queue
  wire seq_alloc_fire = !seq_cq_empty && !seq_sl_use_q[seq_sl_tail_q];
  wire seq_retire_fire = drn_retire_valid;
  assign seq_cq_pop = seq_alloc_fire;

  wire [SW-1:0] seq_sl_tail_d = seq_alloc_fire ? slot_inc(seq_sl_tail_q) : seq_sl_tail_q;
  wire [SW-1:0] seq_sl_head_d = seq_retire_fire ? slot_inc(seq_sl_head_q) : seq_sl_head_q;
  reg [SW-1:0] seq_sl_used_d;
  wire [NSLOT-1:0] seq_sl_use_d;

  always @* begin
    if (seq_alloc_fire && !seq_retire_fire) begin
      seq_sl_used_d = seq_sl_used_q + 1'b1;
    end else if (!seq_alloc_fire && seq_retire_fire) begin
      seq_sl_used_d = seq_sl_used_q - 1'b1;
    end else begin
      seq_sl_used_d = seq_sl_used_q;
    end
  end

  // Slot records and fill pointers
  wire [NSLOT*ERM_TAG_W-1:0] seq_rec_tags;
  wire [NSLOT*MODE_W-1:0] seq_rec_modes;
  wire [NSLOT*ERM_ROW_W-1:0] seq_rec_reps;
  wire [NSLOT-1:0] seq_rec_czero;
  wire [NSLOT-1:0] seq_rec_bt;
  wire [NSLOT-1:0] seq_rec_poison;
  wire [NSLOT-1:0] seq_rec_ready;
  wire [NSLOT-1:0] seq_rec_cred;
  wire [SW:0] seq_a_pick;
  wire [ERM_TAG_W-1:0] seq_a_tag;
  wire [3:0] seq_a_beats;
  wire [SW:0] seq_b_pick;
  wire [ERM_TAG_W-1:0] seq_b_tag;
  wire [SW:0] seq_c_pick;
  wire [ERM_TAG_W-1:0] seq_c_tag;
  wire [3:0] seq_c_beats;
  wire seq_rec_vote_err;

  wire seq_iss_take;
  wire [SW-1:0] seq_iss_cur_slot;

  wire [MODE_W-1:0] seq_rec_mode[0:NSLOT-1];
  wire [ERM_ROW_W-1:0] seq_rec_rep[0:NSLOT-1];

  genvar gs;
  generate
    for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_slot
      wire seq_alloc_here = seq_alloc_fire && (seq_sl_tail_q == gs);
      wire seq_retire_here = seq_retire_fire && (drn_retire_slot == gs);
      assign seq_sl_use_d[gs] = seq_alloc_here || (seq_sl_use_q[gs] && !seq_retire_here);
      assign seq_rec_mode[gs] = seq_rec_modes[gs*MODE_W+:MODE_W];
      assign seq_rec_rep[gs]  = seq_rec_reps[gs*ERM_ROW_W+:ERM_ROW_W];
    end
  endgenerate

  erm_seq_slots #(
      .MODE_W(MODE_W)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .slt_alloc      (seq_alloc_fire),
      .slt_tail       (seq_sl_tail_q),
      .slt_head       (seq_sl_head_q),
      .slt_use        (seq_sl_use_q),
      .slt_new_mode   (seq_dec_mode),
      .slt_new_rep    (seq_dec_rep),
      .slt_new_czero  (seq_dec_czero),
      .slt_new_bt     (seq_dec_bt),
      .slt_new_tag    (seq_dec_tag),
      .slt_new_poison (seq_dec_illegal || seq_dec_par_err),
      .slt_a_done     (sbuf_adone && seq_afill_valid_q),
      .slt_a_bad      (sbuf_abad && seq_afill_valid_q),
      .slt_a_slot     (seq_afill_slot_q),
      .slt_b_done     (sbuf_bdone && seq_bfill_valid_q),
      .slt_b_bad      (sbuf_bbad && seq_bfill_valid_q),
      .slt_b_slot     (seq_bfill_slot_q),
      .slt_c_done     (sbuf_cdone && seq_cfill_valid_q),
      .slt_c_bad      (sbuf_cbad && seq_cfill_valid_q),
      .slt_c_slot     (seq_cfill_slot_q),
      .slt_poison_set (chk_restart_valid && chk_restart_poison),
      .slt_poison_slot(chk_restart_slot),
      .slt_cred_set   (seq_iss_take),
      .slt_cred_slot  (seq_iss_cur_slot),
      .slt_tags       (seq_rec_tags),
      .slt_modes      (seq_rec_modes),
      .slt_reps       (seq_rec_reps),
      .slt_czero      (seq_rec_czero),
      .slt_bt         (seq_rec_bt),
      .slt_poison     (seq_rec_poison),
      .slt_ready      (seq_rec_ready),
      .slt_cred       (seq_rec_cred),
      .slt_a_pick     (seq_a_pick),
      .slt_a_tag      (seq_a_tag),
      .slt_a_beats    (seq_a_beats),
      .slt_b_pick     (seq_b_pick),
      .slt_b_tag      (seq_b_tag),
      .slt_c_pick     (seq_c_pick),
      .slt_c_tag      (seq_c_tag),
      .slt_c_beats    (seq_c_beats),
      .slt_vote_err   (seq_rec_vote_err)
  );

  assign seq_slot_tags   = seq_rec_tags;

  assign seq_afill_valid = seq_afill_valid_q;
  assign seq_afill_slot  = seq_afill_slot_q;
  assign seq_afill_tag   = seq_afill_tag_q;
  assign seq_afill_beats = seq_afill_beats_q;
  assign seq_bfill_valid = seq_bfill_valid_q;
  assign seq_bfill_slot  = seq_bfill_slot_q;
  assign seq_bfill_tag   = seq_bfill_tag_q;
  assign seq_bfill_beats = B_BEATS[3:0];
  assign seq_bfill_bt    = seq_rec_bt[seq_bfill_slot_q];
  assign seq_cfill_valid = seq_cfill_valid_q;
  assign seq_cfill_slot  = seq_cfill_slot_q;
  assign seq_cfill_tag   = seq_cfill_tag_q;
  assign seq_cfill_beats = seq_cfill_beats_q;

  // Allocation notice and events
  wire [SW-1:0] seq_alloc_slot_d = seq_alloc_fire ? seq_sl_tail_q : seq_alloc_slot_q;
  wire [3:0] seq_alloc_rows_d = seq_alloc_fire ? {1'b0, seq_dec_rep} + 4'd1 : seq_alloc_rows_q;
  wire [ERM_TAG_W-1:0] seq_alloc_tag_d = seq_alloc_fire ? seq_dec_tag : seq_alloc_tag_q;

  // A command that fails its parity is a control-state error, and its decode
  // is not trusted, so it never reports an illegal command as well
  reg seq_illegal_evt_q;
  reg seq_state_err_q;
  reg seq_vote_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_illegal_evt_q <= 1'b0;
      seq_state_err_q   <= 1'b0;
      seq_vote_fix_q    <= 1'b0;
    end else begin
      seq_illegal_evt_q <= seq_alloc_fire && seq_dec_illegal && !seq_dec_par_err;
      seq_state_err_q   <= seq_alloc_fire && seq_dec_par_err;
      seq_vote_fix_q    <= seq_ctl_err || seq_rec_vote_err;
    end
  end

  assign seq_alloc_valid = seq_alloc_valid_q;
  assign seq_alloc_slot = seq_alloc_slot_q;
  assign seq_alloc_rows = seq_alloc_rows_q;
  assign seq_alloc_tag = seq_alloc_tag_q;
  assign seq_illegal_evt = seq_illegal_evt_q;
  assign seq_state_err = seq_state_err_q;
  assign seq_vote_fix = seq_vote_fix_q;
  assign seq_idle = seq_cq_empty && (seq_sl_used_q == {SW{1'b0}});
  assign seq_slots_used = seq_sl_used_q;

  // Next issue decision
  wire seq_rs_valid = chk_restart_valid;
  assign seq_iss_cur_slot = seq_rs_valid ? chk_restart_slot : seq_is_slot_q;
  wire [ERM_ROW_W-1:0] seq_cur_row = seq_rs_valid ? chk_restart_row : seq_is_row_q;
  wire seq_cur_open = seq_is_open_q && !seq_rs_valid;
  wire [MODE_W-1:0] seq_cur_mode = seq_rec_mode[seq_iss_cur_slot];
  wire [ERM_ROW_W-1:0] seq_cur_rep = seq_rec_rep[seq_iss_cur_slot];
  wire [3:0] seq_cur_rows = {1'b0, seq_cur_rep} + 4'd1;
  wire seq_cur_last = (seq_cur_row == seq_cur_rep);
  wire seq_cur_cred = seq_rec_cred[seq_iss_cur_slot];

  // The pointer counts slots from the oldest one. With all ten slots in use
  // and issued it wraps onto the oldest slot, which must not issue again.
  localparam [SW-1:0] SLOT_COUNT = NSLOT[SW-1:0];
  wire [SW-1:0] seq_rs_dist = chk_restart_slot - seq_sl_head_q;
  wire [SW-1:0] seq_rs_age = (chk_restart_slot < seq_sl_head_q) ? seq_rs_dist + SLOT_COUNT : seq_rs_dist;
  wire [SW-1:0] seq_cur_age = seq_rs_valid ? seq_rs_age : seq_is_age_q;
  wire seq_cur_pending = (seq_cur_age != seq_sl_used_q);

  // Credits taken in this cycle are not yet in drn_cred_avail
  wire seq_cred_ok = seq_cur_cred || (!seq_cred_take_q && drn_cred_avail >= {3'b000, seq_cur_rows});
  wire seq_seg_bank = !seq_is_bank_q;
  wire seq_bank_free = !(seq_iss_valid_t0 && seq_iss_bsel_t0 == seq_seg_bank);
  wire seq_start_ok = seq_rs_valid || (seq_is_gap_q == {ERM_ROW_W{1'b0}} && seq_bank_free);
  wire seq_cur_ready = seq_cur_pending && seq_rec_ready[seq_iss_cur_slot] && seq_cred_ok;
  wire seq_present = seq_cur_open || (seq_cur_ready && seq_start_ok);
  wire seq_new_seg = seq_present && !seq_cur_open;
  assign seq_iss_take = seq_new_seg && !seq_cur_cred;

  // Segment spacing, a normal segment starts max(rows, B_LOAD) cycles after the
  // previous one
  localparam [ERM_ROW_W-1:0] LOAD_WAIT = ERM_B_LOAD[ERM_ROW_W-1:0] - 1'b1;
  wire [ERM_ROW_W-1:0] seq_seg_left = seq_cur_rep - seq_cur_row;
  wire [ERM_ROW_W-1:0] seq_seg_wait = (seq_seg_left > LOAD_WAIT) ? seq_seg_left : LOAD_WAIT;

  // Next issue state
  reg [SW-1:0] seq_is_slot_d;
  reg [ERM_ROW_W-1:0] seq_is_row_d;
  reg seq_is_open_d;
  reg seq_is_bank_d;
  reg [ERM_ROW_W-1:0] seq_is_gap_d;
  reg [ERM_ISN_W-1:0] seq_is_isn_d;
  reg [SW-1:0] seq_iss_slot_t0_d;
  reg [ERM_ROW_W-1:0] seq_iss_row_t0_d;
  reg [ERM_ISN_W-1:0] seq_iss_isn_t0_d;
  reg seq_iss_poison_t0_d;
  reg seq_iss_czero_t0_d;
  reg seq_iss_bsel_t0_d;
  reg seq_iss_first_t0_d;
  reg seq_iss_last_t0_d;

  wire [SW-1:0] seq_is_age_d = seq_cur_age + {{(SW - 1) {1'b0}}, seq_present && seq_cur_last} -
      {{(SW - 1) {1'b0}}, seq_retire_fire};
  wire [3:0] seq_cred_num_d = seq_iss_take ? seq_cur_rows : 4'd0;

  always @* begin
    seq_is_bank_d = seq_is_bank_q;
    seq_is_gap_d  = seq_is_gap_q;
    if (seq_new_seg) begin
      seq_is_bank_d = seq_seg_bank;
      seq_is_gap_d  = seq_seg_wait;
    end else if (seq_is_gap_q != {ERM_ROW_W{1'b0}}) begin
      seq_is_gap_d = seq_is_gap_q - 1'b1;
    end

    if (seq_present) begin
      seq_iss_slot_t0_d = seq_iss_cur_slot;
      seq_iss_row_t0_d = seq_cur_row;
      seq_iss_isn_t0_d = seq_is_isn_q;
      seq_iss_poison_t0_d = seq_rec_poison[seq_iss_cur_slot] || (seq_rs_valid && chk_restart_poison);
      seq_iss_czero_t0_d = seq_rec_czero[seq_iss_cur_slot];
      seq_iss_bsel_t0_d = seq_new_seg ? seq_seg_bank : seq_is_bank_q;
      seq_iss_first_t0_d = (seq_cur_row == {ERM_ROW_W{1'b0}});
      seq_iss_last_t0_d = seq_cur_last;
      seq_is_isn_d = seq_is_isn_q + 1'b1;
      if (seq_cur_last) begin
        seq_is_slot_d = slot_inc(seq_iss_cur_slot);
        seq_is_row_d  = {ERM_ROW_W{1'b0}};
        seq_is_open_d = 1'b0;
      end else begin
        seq_is_slot_d = seq_iss_cur_slot;
        seq_is_row_d  = seq_cur_row + 1'b1;
        seq_is_open_d = 1'b1;
      end
    end else begin
      seq_iss_slot_t0_d = {SW{1'b0}};
      seq_iss_row_t0_d = {ERM_ROW_W{1'b0}};
      seq_iss_isn_t0_d = {ERM_ISN_W{1'b0}};
      seq_iss_poison_t0_d = 1'b0;
      seq_iss_czero_t0_d = 1'b0;
      seq_iss_bsel_t0_d = 1'b0;
      seq_iss_first_t0_d = 1'b0;
      seq_iss_last_t0_d = 1'b0;
      seq_is_isn_d = seq_is_isn_q;
      seq_is_slot_d = seq_iss_cur_slot;
      seq_is_row_d = seq_cur_row;
      seq_is_open_d = seq_cur_open;
    end
  end

  // Modes, sr, seed and mx of the issued row, covered by the sideband parity
  reg [MODE_W-1:0] seq_iss_mode_t0;
  reg seq_iss_mpar_t0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_iss_mode_t0 <= {MODE_W{1'b0}};
      seq_iss_mpar_t0 <= 1'b0;
    end else if (seq_present) begin
      seq_iss_mode_t0 <= seq_cur_mode;
      seq_iss_mpar_t0 <= ^seq_cur_mode;
    end else begin
      seq_iss_mode_t0 <= {MODE_W{1'b0}};
      seq_iss_mpar_t0 <= 1'b0;
    end
  end

  assign seq_iss_valid  = seq_iss_valid_t0;
  assign seq_iss_slot   = seq_iss_slot_t0;
  assign seq_iss_row    = seq_iss_row_t0;
  assign seq_iss_isn    = seq_iss_isn_t0;
  assign seq_iss_poison = seq_iss_poison_t0;
  assign seq_iss_czero  = seq_iss_czero_t0;
  assign seq_cred_take  = seq_cred_take_q;
  assign seq_cred_num   = seq_cred_num_q;

  // The pointer names a row not yet issued unless a segment is open, a row is
  // presented, or all ten slots are issued and the pointer has wrapped
  assign seq_next_valid = !seq_is_open_q && !seq_iss_valid_t0 && (seq_is_age_q != SLOT_COUNT);
  assign seq_next_slot  = seq_is_slot_q;
  assign seq_next_row   = seq_is_row_q;

  // Next control state
  wire [CTL_W-1:0] seq_ctl_d = {
    seq_cq_key_d,
    seq_cq_wr_d,
    seq_cq_rd_d,
    seq_cq_cnt_d,
    seq_sl_head_d,
    seq_sl_tail_d,
    seq_sl_used_d,
    seq_sl_use_d,
    seq_a_pick[SW],
    seq_a_pick[SW-1:0],
    seq_a_tag,
    seq_a_beats,
    seq_b_pick[SW],
    seq_b_pick[SW-1:0],
    seq_b_tag,
    seq_c_pick[SW],
    seq_c_pick[SW-1:0],
    seq_c_tag,
    seq_c_beats,
    seq_alloc_fire,
    seq_alloc_slot_d,
    seq_alloc_rows_d,
    seq_alloc_tag_d,
    seq_is_slot_d,
    seq_is_row_d,
    seq_is_open_d,
    seq_is_gap_d,
    seq_is_isn_d,
    seq_is_age_d,
    seq_present,
    seq_iss_slot_t0_d,
    seq_iss_row_t0_d,
    seq_iss_isn_t0_d,
    seq_iss_poison_t0_d,
    seq_iss_czero_t0_d,
    seq_iss_bsel_t0_d,
    seq_iss_first_t0_d,
    seq_iss_last_t0_d,
    seq_iss_take,
    seq_cred_num_d,
    seq_is_bank_d
  };

  // All three copies load the value computed from the vote, so an upset in one
  // copy is repaired at the next edge and reported once. The keep attribute
  // stops synthesis from merging the copies, which have the same input.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ctl_a_q <= CTL_RESET;
      seq_ctl_b_q <= CTL_RESET;
      seq_ctl_c_q <= CTL_RESET;
    end else begin
      seq_ctl_a_q <= seq_ctl_d;
      seq_ctl_b_q <= seq_ctl_d;
      seq_ctl_c_q <= seq_ctl_d;
    end
  end

  // Sideband: row fields two cycles after issue, preload mark with the
  // segment's first row
  wire [SB_T1_W-1:0] seq_iss_rowf_t0;
  assign seq_iss_rowf_t0[ERM_SB_VALID] = seq_iss_valid_t0;
  assign seq_iss_rowf_t0[ERM_SB_SLOT_LSB+:SW] = seq_iss_slot_t0;
  assign seq_iss_rowf_t0[ERM_SB_ROW_LSB+:ERM_ROW_W] = seq_iss_row_t0;
  assign seq_iss_rowf_t0[ERM_SB_ISN_LSB+:ERM_ISN_W] = seq_iss_isn_t0;
  assign seq_iss_rowf_t0[ERM_SB_FMT_LSB+:MODE_BASE_W] = seq_iss_mode_t0[MODE_BASE_W-1:0];
  assign seq_iss_rowf_t0[ERM_SB_BSEL] = seq_iss_bsel_t0;
  assign seq_iss_rowf_t0[ERM_SB_FIRST] = seq_iss_first_t0;
  assign seq_iss_rowf_t0[ERM_SB_LAST] = seq_iss_last_t0;

  wire [ERM_SB_PRE_BANK:ERM_SB_PRE_VALID] seq_pre_next;
  assign seq_pre_next[ERM_SB_PRE_VALID] = seq_new_seg;
  assign seq_pre_next[ERM_SB_PRE_SLOT_LSB+:SW] = seq_new_seg ? seq_iss_cur_slot : {SW{1'b0}};
  assign seq_pre_next[ERM_SB_PRE_BANK] = seq_new_seg && seq_seg_bank;

  reg [SB_T1_W-1:0] seq_sb_t1;
  reg seq_sb_par_t1;
  reg [ERM_SB_W-1:0] seq_sb_t2;

  // The DP build has no sr, seed or mx bits to carry and drives them as zero
  wire [ERM_SB_PAR-1:ERM_SB_SR] seq_sb_round_t1;

  generate
    if (VARIANT == ERM_VARIANT_DP) begin : g_round_dp
      assign seq_sb_round_t1 = {ROUND_W{1'b0}};
    end else begin : g_round_lp
      assign seq_iss_rowf_t0[SB_T1_W-1:SB_ROWF_W] = seq_iss_mode_t0[MODE_W-1:MODE_BASE_W];
      assign seq_sb_round_t1 = seq_sb_t1[SB_T1_W-1:SB_ROWF_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sb_t1 <= {SB_T1_W{1'b0}};
      seq_sb_par_t1 <= 1'b0;
      seq_sb_t2 <= {ERM_SB_W{1'b0}};
    end else begin
      seq_sb_t1 <= seq_iss_rowf_t0;
      seq_sb_par_t1 <= seq_iss_mpar_t0 ^ (^{
        seq_iss_valid_t0, seq_iss_slot_t0, seq_iss_row_t0, seq_iss_isn_t0, seq_iss_bsel_t0, seq_iss_first_t0, seq_iss_last_t0
      });
      seq_sb_t2 <= {
        seq_sb_par_t1 ^ (^seq_pre_next), seq_sb_round_t1, seq_pre_next, seq_sb_t1[SB_ROWF_W-1:0]
      };
    end
  end

  assign seq_sb = seq_sb_t2;

endmodule

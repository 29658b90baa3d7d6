// Sequencer: command queue, slot records, operand fill pointers, credits and
// row issue. Commands are decoded at the queue head into a circular queue of
// ten slots, and each operand port is pointed at the oldest slot that still
// lacks its operand. Rows issue one per cycle in command order, in segments
// that alternate B banks, and a restart from the checker rewinds the issue
// pointer so that the failing row and everything after it issue again.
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

  // Static slot record, modes in the low byte in sideband order
  localparam integer REC_FMT_LSB = 0;
  localparam integer REC_INFLUSH = 4;
  localparam integer REC_OUTFLUSH = 5;
  localparam integer REC_ASIGNED = 6;
  localparam integer REC_BSIGNED = 7;
  localparam integer REC_MODE_W = 8;
  localparam integer REC_REP_LSB = 8;
  localparam integer REC_CZERO = 11;
  localparam integer REC_TAG_LSB = 12;
  localparam integer REC_W = 20;

  // Dynamic slot record
  localparam integer DYN_POISON = 0;
  localparam integer DYN_ADONE = 1;
  localparam integer DYN_BDONE = 2;
  localparam integer DYN_CDONE = 3;
  localparam integer DYN_CRED = 4;
  localparam integer DYN_W = 5;

  // Row fields of the sideband, bits 26:0
  localparam integer SB_ROWF_W = ERM_SB_PRE_VALID;

  localparam [SW-1:0] LAST_SLOT = NSLOT[SW-1:0] - 1'b1;

  function [SW-1:0] slot_inc;
    input [SW-1:0] slot;
    begin
      slot_inc = (slot == LAST_SLOT) ? {SW{1'b0}} : slot + 1'b1;
    end
  endfunction

  // Oldest set bit in age order from head, {found, slot}
  function [SW:0] pick_oldest;
    input [NSLOT-1:0] need;
    input [SW-1:0] head;
    integer k;
    reg found_hi;
    reg found_any;
    reg [SW-1:0] slot_hi;
    reg [SW-1:0] slot_any;
    begin
      found_hi  = 1'b0;
      found_any = 1'b0;
      slot_hi   = {SW{1'b0}};
      slot_any  = {SW{1'b0}};
      for (k = NSLOT - 1; k >= 0; k = k - 1) begin
        if (need[k]) begin
          found_any = 1'b1;
          slot_any  = k[SW-1:0];
          if (k[SW-1:0] >= head) begin
            found_hi = 1'b1;
            slot_hi  = k[SW-1:0];
          end
        end
      end
      pick_oldest = found_hi ? {1'b1, slot_hi} : {found_any, slot_any};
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

  localparam integer CTL_CQ_W = 2 * CQ_AW + CQ_CNT_W;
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

  // Command queue with parity generated on acceptance
  reg [ERM_CMD_W-1:0] cq_data_q[0:ERM_CMDQ_DEPTH-1];
  reg [ERM_CMDQ_DEPTH-1:0] cq_par_q;

  wire cq_full = (cq_cnt_q == ERM_CMDQ_DEPTH[CQ_CNT_W-1:0]);
  wire cq_empty = (cq_cnt_q == {CQ_CNT_W{1'b0}});
  wire cq_push = seq_cmd_valid && seq_cmd_ready;
  wire cq_pop;

  assign seq_cmd_ready = seq_up_q && reg_enable && !cq_full;

  integer cq_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cq_i = 0; cq_i < ERM_CMDQ_DEPTH; cq_i = cq_i + 1) begin
        cq_data_q[cq_i] <= {ERM_CMD_W{1'b0}};
      end
      cq_par_q <= {ERM_CMDQ_DEPTH{1'b0}};
    end else if (cq_push) begin
      cq_data_q[cq_wr_q] <= seq_cmd_data;
      cq_par_q[cq_wr_q]  <= ^seq_cmd_data;
    end
  end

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
  wire [ERM_CMD_W-1:0] dec_cmd = cq_data_q[cq_rd_q];
  wire dec_par_err = ^{dec_cmd, cq_par_q[cq_rd_q]};
  wire [ERM_CMD_FMT_W-1:0] dec_fmt = dec_cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  wire dec_fmt_ok = (VARIANT == ERM_VARIANT_DP) ?
      (dec_fmt == ERM_FMT_FP64 || dec_fmt == ERM_FMT_FP32) : (dec_fmt <= ERM_FMT_INT8);
  wire dec_illegal = |(dec_cmd & ERM_CMD_RSVD_MASK) || !dec_fmt_ok;
  wire dec_czero = dec_cmd[ERM_CMD_CZERO_BIT];

  wire [REC_W-1:0] dec_rec;
  assign dec_rec[REC_FMT_LSB+:ERM_CMD_FMT_W] = dec_fmt;
  assign dec_rec[REC_INFLUSH] = dec_cmd[ERM_CMD_INFLUSH_BIT];
  assign dec_rec[REC_OUTFLUSH] = dec_cmd[ERM_CMD_OUTFLUSH_BIT];
  assign dec_rec[REC_ASIGNED] = dec_cmd[ERM_CMD_ASIGNED_BIT];
  assign dec_rec[REC_BSIGNED] = dec_cmd[ERM_CMD_BSIGNED_BIT];
  assign dec_rec[REC_REP_LSB+:ERM_ROW_W] = dec_cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W];
  assign dec_rec[REC_CZERO] = dec_czero;
  assign dec_rec[REC_TAG_LSB+:ERM_TAG_W] = dec_cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];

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

  // Slot records
  reg [NSLOT*REC_W-1:0] rec_stat_q;
  reg [NSLOT-1:0] rec_mpar_q;
  reg [NSLOT-1:0] rec_spar_q;
  reg [NSLOT*DYN_W-1:0] rec_dyn_q;
  reg [NSLOT-1:0] rec_dpar_q;
  reg [NSLOT-1:0] rec_seen_q;

  wire [ERM_TAG_W-1:0] rec_tag[0:NSLOT-1];
  wire [ERM_ROW_W-1:0] rec_rep[0:NSLOT-1];
  wire [REC_MODE_W-1:0] rec_mode[0:NSLOT-1];
  wire [NSLOT-1:0] rec_err;
  wire [NSLOT-1:0] rec_poison;
  wire [NSLOT-1:0] rec_ready;
  wire [NSLOT-1:0] rec_cred;
  wire [NSLOT-1:0] rec_czero;
  wire [NSLOT-1:0] need_a;
  wire [NSLOT-1:0] need_b;
  wire [NSLOT-1:0] need_c;

  wire a_done = sbuf_adone && afill_valid_q;
  wire b_done = sbuf_bdone && bfill_valid_q;
  wire c_done = sbuf_cdone && cfill_valid_q;
  wire a_bad = sbuf_abad && afill_valid_q;
  wire b_bad = sbuf_bbad && bfill_valid_q;
  wire c_bad = sbuf_cbad && cfill_valid_q;

  // Issue decision signals used by the slot records
  wire iss_take;
  wire [SW-1:0] iss_cur_slot;

  genvar gs;
  generate
    for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_slot
      wire [REC_W-1:0] stat = rec_stat_q[gs*REC_W+:REC_W];
      wire [DYN_W-1:0] dyn = rec_dyn_q[gs*DYN_W+:DYN_W];
      wire [DYN_W-1:0] dyn_set;
      wire [DYN_W-1:0] dyn_new;
      wire [DYN_W-1:0] dyn_init;
      wire alloc_here = alloc_fire && (sl_tail_q == gs);
      wire retire_here = retire_fire && (drn_retire_slot == gs);

      assign sl_use_d[gs] = alloc_here || (sl_use_q[gs] && !retire_here);

      assign rec_tag[gs] = stat[REC_TAG_LSB+:ERM_TAG_W];
      assign rec_rep[gs] = stat[REC_REP_LSB+:ERM_ROW_W];
      assign rec_mode[gs] = stat[REC_MODE_W-1:0];
      assign rec_err[gs] = sl_use_q[gs] && (^{stat[REC_MODE_W-1:0], rec_mpar_q[gs]} ||
          ^{stat[REC_W-1:REC_MODE_W], rec_spar_q[gs]} || ^{dyn, rec_dpar_q[gs]});
      assign rec_poison[gs] = dyn[DYN_POISON] || rec_err[gs];
      assign rec_cred[gs] = dyn[DYN_CRED];
      assign rec_czero[gs] = stat[REC_CZERO];

      // A record that fails its parity stops waiting for operands, because a
      // corrupted tag would otherwise hold its ports forever. The slot then
      // issues poisoned and its packets are dropped as strays.
      assign rec_ready[gs] = sl_use_q[gs] &&
          ((dyn[DYN_ADONE] && dyn[DYN_BDONE] && dyn[DYN_CDONE]) || rec_err[gs]);
      assign need_a[gs] = sl_use_q[gs] && !dyn[DYN_ADONE] && !rec_err[gs] &&
          !(a_done && afill_slot_q == gs);
      assign need_b[gs] = sl_use_q[gs] && !dyn[DYN_BDONE] && !rec_err[gs] &&
          !(b_done && bfill_slot_q == gs);
      assign need_c[gs] = sl_use_q[gs] && !dyn[DYN_CDONE] && !rec_err[gs] &&
          !(c_done && cfill_slot_q == gs);

      assign dyn_set[DYN_POISON] = rec_err[gs] ||
          (a_bad && afill_slot_q == gs) ||
          (b_bad && bfill_slot_q == gs) ||
          (c_bad && cfill_slot_q == gs) ||
          (chk_restart_valid && chk_restart_poison && chk_restart_slot == gs);
      assign dyn_set[DYN_ADONE] = a_done && afill_slot_q == gs;
      assign dyn_set[DYN_BDONE] = b_done && bfill_slot_q == gs;
      assign dyn_set[DYN_CDONE] = c_done && cfill_slot_q == gs;
      assign dyn_set[DYN_CRED] = iss_take && iss_cur_slot == gs;
      assign dyn_new = dyn | dyn_set;

      assign dyn_init[DYN_POISON] = dec_illegal || dec_par_err;
      assign dyn_init[DYN_ADONE] = 1'b0;
      assign dyn_init[DYN_BDONE] = 1'b0;
      assign dyn_init[DYN_CDONE] = dec_czero;
      assign dyn_init[DYN_CRED] = 1'b0;

      // Parity of the dynamic bits is toggled, never regenerated, so an
      // earlier flip stays visible
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_stat_q[gs*REC_W+:REC_W] <= {REC_W{1'b0}};
          rec_mpar_q[gs] <= 1'b0;
          rec_spar_q[gs] <= 1'b0;
          rec_dyn_q[gs*DYN_W+:DYN_W] <= {DYN_W{1'b0}};
          rec_dpar_q[gs] <= 1'b0;
          rec_seen_q[gs] <= 1'b0;
        end else if (alloc_here) begin
          rec_stat_q[gs*REC_W+:REC_W] <= dec_rec;
          rec_mpar_q[gs] <= ^dec_rec[REC_MODE_W-1:0];
          rec_spar_q[gs] <= ^dec_rec[REC_W-1:REC_MODE_W];
          rec_dyn_q[gs*DYN_W+:DYN_W] <= dyn_init;
          rec_dpar_q[gs] <= ^dyn_init;
          rec_seen_q[gs] <= 1'b0;
        end else begin
          rec_dyn_q[gs*DYN_W+:DYN_W] <= dyn_new;
          rec_dpar_q[gs] <= rec_dpar_q[gs] ^ (^(dyn_new ^ dyn));
          if (rec_err[gs]) begin
            rec_seen_q[gs] <= 1'b1;
          end
        end
      end

      assign seq_slot_tags[gs*ERM_TAG_W+:ERM_TAG_W] = stat[REC_TAG_LSB+:ERM_TAG_W];
    end
  endgenerate

  // Fill pointers, the next slot is ready at the edge of the done
  wire [SW:0] a_pick = pick_oldest(need_a, sl_head_q);
  wire [SW:0] b_pick = pick_oldest(need_b, sl_head_q);
  wire [SW:0] c_pick = pick_oldest(need_c, sl_head_q);
  wire [ERM_TAG_W-1:0] a_tag = rec_tag[a_pick[SW-1:0]];
  wire [ERM_TAG_W-1:0] b_tag = rec_tag[b_pick[SW-1:0]];
  wire [ERM_TAG_W-1:0] c_tag = rec_tag[c_pick[SW-1:0]];
  wire [ERM_ROW_W-1:0] a_rep = rec_rep[a_pick[SW-1:0]];
  wire [ERM_ROW_W-1:0] c_rep = rec_rep[c_pick[SW-1:0]];
  wire [3:0] a_beats = {1'b0, a_rep} + 4'd1;
  wire [3:0] c_beats = {1'b0, c_rep} + 4'd1;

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
  wire [3:0] alloc_rows_d = alloc_fire ? {1'b0, dec_rec[REC_REP_LSB+:ERM_ROW_W]} + 4'd1 :
      alloc_rows_q;
  wire [ERM_TAG_W-1:0] alloc_tag_d = alloc_fire ? dec_rec[REC_TAG_LSB+:ERM_TAG_W] : alloc_tag_q;

  reg illegal_evt_q;
  reg state_err_q;
  reg vote_fix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_evt_q <= 1'b0;
      state_err_q   <= 1'b0;
      vote_fix_q    <= 1'b0;
    end else begin
      illegal_evt_q <= alloc_fire && dec_illegal;
      state_err_q   <= (alloc_fire && dec_par_err) || |(rec_err & ~rec_seen_q);
      vote_fix_q    <= ctl_err;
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
  wire [REC_MODE_W-1:0] cur_mode = rec_mode[iss_cur_slot];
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

  // The stored mode parity goes into the sideband parity, so a flipped mode
  // bit reaches stage 0 as a sideband parity error
  wire cur_mpar = rec_mpar_q[iss_cur_slot];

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
  reg [REC_MODE_W-1:0] iss_mode_q;
  reg iss_mpar_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_mode_q <= {REC_MODE_W{1'b0}};
      iss_mpar_q <= 1'b0;
    end else if (present) begin
      iss_mode_q <= cur_mode;
      iss_mpar_q <= cur_mpar;
    end else begin
      iss_mode_q <= {REC_MODE_W{1'b0}};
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

  // Control state registers. All three copies load the value computed from
  // the vote in every cycle, so an upset in one copy is repaired at the next
  // edge and reported once.
  wire [CTL_W-1:0] ctl_d = {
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
  assign iss_rowf[ERM_SB_FMT_LSB+:REC_MODE_W] = iss_mode_q;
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

// Bound checker for erm_seq

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_seq_sva #(
    parameter integer VARIANT = 0,
    // Slot modes of the build: 8 in DP, with sr, seed and mx 26 in LP
    parameter integer MODE_W = (VARIANT == 1) ? 8 : 26
) (
    input logic clk,
    input logic rst_n,

    input logic        seq_cmd_valid,
    input logic        seq_cmd_ready,
    input logic [63:0] seq_cmd_data,

    input logic       seq_afill_valid,
    input logic [3:0] seq_afill_slot,
    input logic [7:0] seq_afill_tag,
    input logic [3:0] seq_afill_beats,
    input logic       sbuf_adone,
    input logic       seq_bfill_valid,
    input logic [3:0] seq_bfill_slot,
    input logic [7:0] seq_bfill_tag,
    input logic       seq_bfill_bt,
    input logic       sbuf_bdone,
    input logic       seq_cfill_valid,
    input logic [3:0] seq_cfill_slot,
    input logic [7:0] seq_cfill_tag,
    input logic [3:0] seq_cfill_beats,
    input logic       sbuf_cdone,

    input logic       seq_alloc_valid,
    input logic [3:0] seq_alloc_slot,
    input logic [3:0] seq_alloc_rows,
    input logic [7:0] seq_alloc_tag,

    input logic [6:0] drn_cred_avail,
    input logic       seq_cred_take,
    input logic [3:0] seq_cred_num,

    input logic        seq_iss_valid,
    input logic [ 3:0] seq_iss_slot,
    input logic [ 2:0] seq_iss_row,
    input logic [ 7:0] seq_iss_isn,
    input logic        seq_iss_poison,
    input logic        seq_iss_czero,
    input logic [51:0] seq_sb,

    input logic       chk_restart_valid,
    input logic [3:0] chk_restart_slot,
    input logic [2:0] chk_restart_row,
    input logic       chk_restart_poison,

    input logic       drn_retire_valid,
    input logic [3:0] drn_retire_slot,

    input logic [3:0] seq_slots_used,
    input logic       seq_illegal_evt,
    input logic       seq_state_err,
    input logic       seq_vote_fix,

    // Internal state
    input logic [2:0] seq_cq_cnt_q,
    input logic       seq_cq_push,
    input logic       seq_cq_pop,
    input logic [3:0] seq_sl_head_q,
    input logic [3:0] seq_sl_tail_q,
    input logic [9:0] seq_sl_use_q,
    input logic [3:0] seq_sl_used_q,
    input logic [3:0] seq_is_age_q,
    input logic       seq_alloc_fire,
    input logic       seq_dec_par_err,
    input logic [9:0] seq_rec_bt,
    input logic [10*MODE_W-1:0] seq_rec_modes,
    input logic [3:0] seq_is_slot_q,
    input logic [2:0] seq_is_row_q,
    input logic       seq_iss_bsel_t0,
    input logic       seq_iss_first_t0,
    input logic       seq_iss_last_t0,
    input logic       seq_cur_ready,
    input logic       seq_ctl_err,
    input logic       seq_rec_vote_err,
    input logic       seq_next_valid,
    input logic [3:0] seq_next_slot,
    input logic [2:0] seq_next_row
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int NSLOT = ERM_SLOTS;

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Shadow state: rows per slot, credits taken, last preload bank
  logic [3:0] sva_rows[NSLOT];
  logic [NSLOT-1:0] sva_taken;
  logic sva_bank;
  logic sva_bank_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_taken <= '0;
      sva_bank <= 1'b0;
      sva_bank_seen <= 1'b0;
      for (int i = 0; i < NSLOT; i++) sva_rows[i] <= 4'd0;
    end else begin
      if (seq_alloc_valid) begin
        sva_rows[seq_alloc_slot]  <= seq_alloc_rows;
        sva_taken[seq_alloc_slot] <= 1'b0;
      end
      if (seq_cred_take) sva_taken[seq_iss_slot] <= 1'b1;
      if (seq_sb[ERM_SB_PRE_VALID]) begin
        sva_bank <= seq_sb[ERM_SB_PRE_BANK];
        sva_bank_seen <= 1'b1;
      end
    end
  end

  // Commands as accepted, and per slot the tag, M, C = 0, bt, sr, seed and mx
  // of the command that owns it, whether its queue entry failed parity, and
  // whether the build's decode rules make it illegal
  localparam int CQ_DEPTH = ERM_CMDQ_DEPTH;

  logic [63:0] sva_cmd[CQ_DEPTH];
  logic [$clog2(CQ_DEPTH)-1:0] sva_cq_wr;
  logic [$clog2(CQ_DEPTH)-1:0] sva_cq_rd;
  logic [7:0] sva_tag[NSLOT];
  logic [3:0] sva_m[NSLOT];
  logic [NSLOT-1:0] sva_czero;
  logic [NSLOT-1:0] sva_par_bad;
  logic [NSLOT-1:0] sva_bt;
  logic [NSLOT-1:0] sva_illegal;
  logic [ERM_CMD_SEED_W+1:0] sva_round[NSLOT];

  wire [63:0] sva_head = sva_cmd[sva_cq_rd];

  // Decode rules of the command word. The DP build has FP64 and FP32 only and
  // reserves sr, seed and mx, and block scaling has no BF16, FP16 or INT4
  // form.
  wire [3:0] sva_head_fmt = sva_head[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  wire sva_head_rsvd = (VARIANT == ERM_VARIANT_DP) ? |(sva_head & ERM_CMD_RSVD_MASK_DP) :
      |(sva_head & ERM_CMD_RSVD_MASK_LP);
  wire sva_head_fmt_bad = (VARIANT == ERM_VARIANT_DP) ?
      !(sva_head_fmt == ERM_FMT_FP64 || sva_head_fmt == ERM_FMT_FP32) :
      !(sva_head_fmt <= ERM_FMT_E2M3 || sva_head_fmt == ERM_FMT_E3M2);
  wire sva_head_mx_bad = VARIANT != ERM_VARIANT_DP && sva_head[ERM_CMD_MX_BIT] &&
      (sva_head_fmt == ERM_FMT_BF16 || sva_head_fmt == ERM_FMT_FP16 ||
       sva_head_fmt == ERM_FMT_INT4);
  wire sva_head_illegal = sva_head_rsvd || sva_head_fmt_bad || sva_head_mx_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_cq_wr   <= '0;
      sva_cq_rd   <= '0;
      sva_czero   <= '0;
      sva_par_bad <= '0;
      sva_bt      <= '0;
      sva_illegal <= '0;
      for (int i = 0; i < CQ_DEPTH; i++) sva_cmd[i] <= '0;
      for (int i = 0; i < NSLOT; i++) begin
        sva_tag[i] <= 8'd0;
        sva_m[i] <= 4'd0;
        sva_round[i] <= '0;
      end
    end else begin
      if (seq_cq_push) begin
        sva_cmd[sva_cq_wr] <= seq_cmd_data;
        sva_cq_wr <= sva_cq_wr + 1'b1;
      end
      if (seq_cq_pop) sva_cq_rd <= sva_cq_rd + 1'b1;
      if (seq_alloc_fire) begin
        sva_tag[seq_sl_tail_q] <= sva_head[ERM_CMD_TAG_LSB+:ERM_TAG_W];
        sva_m[seq_sl_tail_q] <= {1'b0, sva_head[ERM_CMD_REP_LSB+:ERM_CMD_REP_W]} + 4'd1;
        sva_czero[seq_sl_tail_q] <= sva_head[ERM_CMD_CZERO_BIT];
        sva_par_bad[seq_sl_tail_q] <= seq_dec_par_err;
        sva_bt[seq_sl_tail_q] <= sva_head[ERM_CMD_BT_BIT];
        sva_illegal[seq_sl_tail_q] <= sva_head_illegal;
        sva_round[seq_sl_tail_q] <= {
          sva_head[ERM_CMD_MX_BIT], sva_head[ERM_CMD_SEED_LSB+:ERM_CMD_SEED_W], sva_head[ERM_CMD_SR_BIT]
        };
      end
    end
  end

  // Row age from the oldest slot
  function automatic int age_key(input logic [3:0] slot, input logic [2:0] row,
                                 input logic [3:0] head);
    return ((int'(slot) - int'(head) + NSLOT) % NSLOT) * ERM_ROWS_MAX + int'(row);
  endfunction

  // Ready low after reset
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !seq_cmd_ready);

  // Command handshake
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_valid && !seq_cmd_ready |=> (warm >= 1 |-> seq_cmd_valid && $stable(
      seq_cmd_data
  )));

  // Queue bounds
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cq_push |-> seq_cq_cnt_q != 3'd4);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cq_pop |-> seq_cq_cnt_q != 3'd0);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cq_cnt_q <= 3'd4);

  // Slots
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_slots_used <= 4'(NSLOT));
  a_slots_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(seq_slots_used) == $countones(
      seq_sl_use_q
  ));
  a_pointer_age :
  assert property (@(posedge clk) disable iff (!rst_n) seq_is_age_q <= seq_sl_used_q);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_alloc_fire |-> !seq_sl_use_q[seq_sl_tail_q]);
  a_retire_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_retire_valid |-> drn_retire_slot == seq_sl_head_q && seq_sl_use_q[seq_sl_head_q]);

  // Drain side, as the sequencer proof assumes it. Credits never exceed the
  // result FIFO, and a slot retires only once every row has issued.
  logic [3:0] sva_issued[NSLOT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NSLOT; i++) sva_issued[i] <= 4'd0;
    end else begin
      if (seq_alloc_valid) sva_issued[seq_alloc_slot] <= 4'd0;
      if (seq_iss_valid) sva_issued[seq_iss_slot] <= {1'b0, seq_iss_row} + 4'd1;
    end
  end

  a_cred_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drn_cred_avail <= 7'(ERM_FIFO_ROWS));

  a_retire_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_retire_valid |-> sva_issued[drn_retire_slot] == sva_rows[drn_retire_slot]);

  c_cred_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      drn_cred_avail == 7'(ERM_FIFO_ROWS) ##1 seq_cred_take && warm >= 1);

  // A retire from a full table, and the freed slot allocated in the next
  // cycle. The allocation notice is one cycle later again.
  c_retire_realloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      drn_retire_valid && seq_slots_used == 4'(NSLOT) ##1 seq_alloc_fire && warm >= 1);

  // Fill pointers hold until done
  logic [3:0] afill_last;
  logic [3:0] bfill_last;
  logic [3:0] cfill_last;

  always_ff @(posedge clk) begin
    afill_last <= seq_afill_slot;
    bfill_last <= seq_bfill_slot;
    cfill_last <= seq_cfill_slot;
  end

  wire afill_kept = seq_afill_valid && seq_afill_slot == afill_last;
  wire bfill_kept = seq_bfill_valid && seq_bfill_slot == bfill_last;
  wire cfill_kept = seq_cfill_valid && seq_cfill_slot == cfill_last;

  a_afill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_afill_valid && !sbuf_adone |=> (warm >= 1 |-> afill_kept));
  a_bfill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_bfill_valid && !sbuf_bdone |=> (warm >= 1 |-> bfill_kept));
  a_cfill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cfill_valid && !sbuf_cdone |=> (warm >= 1 |-> cfill_kept));
  a_adone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_adone |-> seq_afill_valid);
  a_bdone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_bdone |-> seq_bfill_valid);
  a_cdone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_cdone |-> seq_cfill_valid);

  // A slot, its fill pointers and its rows follow the tag, M and C = 0 of the
  // command as accepted, even when its queue entry was upset
  a_alloc_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_alloc_valid |-> seq_alloc_tag == sva_tag[seq_alloc_slot] &&
          seq_alloc_rows == sva_m[seq_alloc_slot]);
  a_afill_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_afill_valid |-> seq_afill_tag == sva_tag[seq_afill_slot] &&
          seq_afill_beats == sva_m[seq_afill_slot]);
  a_bfill_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_bfill_valid |-> seq_bfill_tag == sva_tag[seq_bfill_slot]);
  a_cfill_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cfill_valid |-> !sva_czero[seq_cfill_slot] && seq_cfill_tag == sva_tag[seq_cfill_slot] &&
          seq_cfill_beats == sva_m[seq_cfill_slot]);
  a_issue_czero_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid |-> seq_iss_czero == sva_czero[seq_iss_slot]);

  // The B pointer carries bt of the slot it names, from the voted record and
  // as accepted
  a_bfill_bt_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_bfill_valid |-> seq_bfill_bt == seq_rec_bt[seq_bfill_slot]);
  a_bfill_bt_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_bfill_valid && !sva_par_bad[seq_bfill_slot] |-> seq_bfill_bt == sva_bt[seq_bfill_slot]);

  // Decode. A command that passes its parity is illegal exactly when a
  // reserved bit of the build is set, its format is not one of the build's,
  // or it sets mx with BF16, FP16 or INT4, and every row of an illegal
  // command issues poisoned.
  a_decode_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_alloc_fire && !seq_dec_par_err && sva_head_rsvd |=> (warm >= 1 |-> seq_illegal_evt));
  a_decode_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_alloc_fire && !seq_dec_par_err && sva_head_fmt_bad |=> (warm >= 1 |-> seq_illegal_evt));
  a_decode_mx :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_alloc_fire && !seq_dec_par_err && sva_head_mx_bad |=> (warm >= 1 |-> seq_illegal_evt));
  a_decode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_alloc_fire && !seq_dec_par_err && sva_head_illegal) |=> (warm >= 1 |->
          !seq_illegal_evt));
  a_illegal_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && sva_illegal[seq_iss_slot] |-> seq_iss_poison);

  // A queue entry that fails parity is reported once and every row of its
  // instruction issues poisoned
  a_parity_event :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 |-> seq_state_err == $past(
      seq_alloc_fire && seq_dec_par_err
  ));
  a_parity_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && sva_par_bad[seq_iss_slot] |-> seq_iss_poison);

  // Credits with the first row
  a_cred_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cred_take |-> !sva_taken[seq_iss_slot]);
  a_cred_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cred_take |-> seq_iss_valid && seq_iss_row == 3'd0 &&
          seq_cred_num == sva_rows[seq_iss_slot]);
  a_cred_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid |-> sva_taken[seq_iss_slot] || seq_cred_take);

  // Issued rows in range
  a_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid |-> seq_sl_use_q[seq_iss_slot] && 4'(seq_iss_row) < sva_rows[seq_iss_slot]);

  // Issue fields rest at zero between rows, so the read side never acts on them
  a_issue_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_iss_valid |-> !seq_iss_poison && !seq_iss_czero && seq_iss_row == 3'd0);

  // Consecutive rows in a segment
  a_issue_next_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && !seq_iss_last_t0 && !chk_restart_valid |=> (warm >= 1 |->
          seq_iss_valid && seq_iss_slot == $past(
      seq_iss_slot
  ) && seq_iss_row == $past(
      seq_iss_row
  ) + 3'd1));
  a_issue_isn :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid ##1 seq_iss_valid && warm >= 1 |-> seq_iss_isn == $past(
      seq_iss_isn
  ) + 8'd1);

  // Restart target and timing
  a_restart_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid && seq_cur_ready |=> (warm >= 1 |->
          seq_iss_valid && seq_iss_slot == $past(
      chk_restart_slot
  ) && seq_iss_row == $past(
      chk_restart_row
  ) && seq_sb[ERM_SB_PRE_VALID]));
  a_restart_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid && !(seq_slots_used == 4'(NSLOT) && seq_is_slot_q == seq_sl_head_q &&
                             seq_is_row_q == 3'd0) |->
          age_key(
      chk_restart_slot, chk_restart_row, seq_sl_head_q
  ) <= age_key(
      seq_is_slot_q, seq_is_row_q, seq_sl_head_q
  ));
  a_restart_poison_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid && chk_restart_poison && seq_cur_ready |=> (warm >= 1 |-> seq_iss_poison));

  // Sideband fields and parity
  a_sb_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ^seq_sb == 1'b0);
  a_sb_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid ##2 warm >= 2 |-> seq_sb[ERM_SB_VALID] &&
          seq_sb[ERM_SB_SLOT_LSB+:4] == $past(
      seq_iss_slot, 2
  ) && seq_sb[ERM_SB_ROW_LSB+:3] == $past(
      seq_iss_row, 2
  ) && seq_sb[ERM_SB_ISN_LSB+:8] == $past(
      seq_iss_isn, 2
  ) && seq_sb[ERM_SB_BSEL] == $past(
      seq_iss_bsel_t0, 2
  ) && seq_sb[ERM_SB_FIRST] == $past(
      seq_iss_first_t0, 2
  ) && seq_sb[ERM_SB_LAST] == $past(
      seq_iss_last_t0, 2
  ));
  a_sb_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_iss_valid ##2 warm >= 2 |-> !seq_sb[ERM_SB_VALID]);

  // sr, seed and mx of the command as accepted, zero without a row and in DP
  wire [ERM_CMD_SEED_W+1:0] sva_iss_round =
      (VARIANT == ERM_VARIANT_DP || !seq_iss_valid) ? '0 : sva_round[seq_iss_slot];
  wire [ERM_CMD_SEED_W+1:0] sva_sb_round = seq_sb[ERM_SB_PAR-1:ERM_SB_SR];

  // mx of the issued row's voted slot record, the top mode bit in LP
  wire sva_iss_rec_mx = (VARIANT == ERM_VARIANT_DP) ? 1'b0 :
      seq_rec_modes[int'(seq_iss_slot)*MODE_W+MODE_W-1];

  a_sb_mx_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid ##2 warm >= 2 |-> seq_sb[ERM_SB_MX] == $past(
      sva_iss_rec_mx, 2
  ));

  a_sb_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_iss_valid && sva_par_bad[seq_iss_slot]) ##2 warm >= 2 |-> sva_sb_round == $past(
      sva_iss_round, 2
  ));
  a_sb_round_dp :
  assert property (@(posedge clk) disable iff (!rst_n)
      VARIANT == ERM_VARIANT_DP |-> sva_sb_round == '0);

  a_preload_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sb[ERM_SB_PRE_VALID] |-> seq_iss_valid &&
          seq_sb[ERM_SB_PRE_SLOT_LSB+:4] == seq_iss_slot &&
          seq_sb[ERM_SB_PRE_BANK] == seq_iss_bsel_t0);
  a_preload_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && seq_iss_first_t0 |-> seq_sb[ERM_SB_PRE_VALID]);
  a_bank_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sb[ERM_SB_PRE_VALID] && sva_bank_seen |-> seq_sb[ERM_SB_PRE_BANK] != sva_bank);
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= 1 && seq_sb[ERM_SB_PRE_VALID] |-> !($past(
      seq_iss_valid
  ) && $past(
      seq_iss_bsel_t0
  ) == seq_sb[ERM_SB_PRE_BANK]));

  // Vote-fix pulses
  a_vote_fix_exact :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 |-> seq_vote_fix == $past(
      seq_ctl_err || seq_rec_vote_err
  ));

  // A valid next row is the first row of its segment, issued next unless a
  // restart comes first
  a_next_row_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_next_valid && !chk_restart_valid ##1 seq_iss_valid && warm >= 1 |->
          seq_iss_slot == $past(
      seq_next_slot
  ) && seq_iss_row == $past(
      seq_next_row
  ));

  // Covers
  c_ctl_err :
  cover property (@(posedge clk) disable iff (!rst_n) seq_ctl_err);
  c_rec_vote_err :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rec_vote_err);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) chk_restart_valid);
  c_restart_b2b :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid ##1 chk_restart_valid && warm >= 1);
  c_restart_poison :
  cover property (@(posedge clk) disable iff (!rst_n) chk_restart_valid && chk_restart_poison);
  c_restart_unissued :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid && chk_restart_slot == seq_is_slot_q && chk_restart_row == seq_is_row_q);
  c_poison_issue :
  cover property (@(posedge clk) disable iff (!rst_n) seq_iss_valid && seq_iss_poison);
  c_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) seq_illegal_evt);
  c_mx_row :
  cover property (@(posedge clk) disable iff (!rst_n) seq_sb[ERM_SB_VALID] && seq_sb[ERM_SB_MX]);
  c_mx_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid ##1 seq_iss_valid && sva_round[seq_iss_slot][ERM_CMD_SEED_W+1]
      && warm >= 1);
  c_bfill_bt :
  cover property (@(posedge clk) disable iff (!rst_n) seq_bfill_valid && seq_bfill_bt && sbuf_bdone);
  c_parity_poison :
  cover property (@(posedge clk) disable iff (!rst_n) seq_iss_valid && sva_par_bad[seq_iss_slot]);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cq_cnt_q == 3'd4);
  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) seq_slots_used == 4'(NSLOT));
  c_segment_b2b :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && seq_iss_last_t0 ##1 seq_iss_valid && seq_iss_first_t0 && warm >= 1);

  // Twins of the sequencer proof

  // Reference issue pointer and operand state for the order and progress
  // twins. The pointer follows the row after the last one issued, or the
  // restart row. A restart also clears the wait count, because the proof
  // never restarts.
  localparam int STALL_MAX = 8;

  logic [NSLOT-1:0] twin_owned;
  logic [NSLOT-1:0] twin_has_a;
  logic [NSLOT-1:0] twin_has_b;
  logic [NSLOT-1:0] twin_has_c;
  logic [3:0] twin_slot;
  logic [2:0] twin_row;
  logic [4:0] twin_stall;

  wire [3:0] twin_rows = sva_rows[twin_slot];
  wire twin_operands = twin_has_a[twin_slot] && twin_has_b[twin_slot] &&
      (twin_has_c[twin_slot] || sva_czero[twin_slot]);
  wire twin_credit = sva_taken[twin_slot] || 7'(twin_rows) <= drn_cred_avail;
  wire twin_pending = 4'(twin_row) < twin_rows && sva_issued[twin_slot] != twin_rows;
  wire twin_ready = twin_owned[twin_slot] && twin_pending && twin_operands && twin_credit;
  wire twin_iss_last = 4'(seq_iss_row) == sva_rows[seq_iss_slot] - 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_owned <= '0;
      twin_has_a <= '0;
      twin_has_b <= '0;
      twin_has_c <= '0;
      twin_slot  <= 4'd0;
      twin_row   <= 3'd0;
      twin_stall <= 5'd0;
    end else begin
      if (drn_retire_valid) twin_owned[drn_retire_slot] <= 1'b0;
      if (seq_alloc_valid) begin
        twin_owned[seq_alloc_slot] <= 1'b1;
        twin_has_a[seq_alloc_slot] <= 1'b0;
        twin_has_b[seq_alloc_slot] <= 1'b0;
        twin_has_c[seq_alloc_slot] <= 1'b0;
      end
      if (sbuf_adone && seq_afill_valid) twin_has_a[seq_afill_slot] <= 1'b1;
      if (sbuf_bdone && seq_bfill_valid) twin_has_b[seq_bfill_slot] <= 1'b1;
      if (sbuf_cdone && seq_cfill_valid) twin_has_c[seq_cfill_slot] <= 1'b1;

      if (chk_restart_valid) begin
        twin_slot <= chk_restart_slot;
        twin_row  <= chk_restart_row;
      end else if (seq_iss_valid && twin_iss_last) begin
        twin_slot <= (seq_iss_slot == 4'(NSLOT - 1)) ? 4'd0 : seq_iss_slot + 4'd1;
        twin_row  <= 3'd0;
      end else if (seq_iss_valid) begin
        twin_slot <= seq_iss_slot;
        twin_row  <= seq_iss_row + 3'd1;
      end

      if (seq_iss_valid || chk_restart_valid || !twin_ready) twin_stall <= 5'd0;
      else if (twin_stall != 5'd31) twin_stall <= twin_stall + 5'd1;
    end
  end

  // Issue order
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid |-> seq_iss_slot == twin_slot && seq_iss_row == twin_row);

  // Issue within 8 cycles
  a_issue_progress :
  assert property (@(posedge clk) disable iff (!rst_n) twin_stall <= 5'(STALL_MAX));

  // The proof's cover of a wait, the bound of 8 is not shown to be tight
  c_issue_wait :
  cover property (@(posedge clk) disable iff (!rst_n) twin_stall == 5'd1);

  // Without an upset the copies agree and the vote never repairs. Tests that
  // upset voted copies with the checkers on pass +erm_upsets, because there a
  // repair is the outcome they check.
  bit upsets;
  initial upsets = $test$plusargs("erm_upsets");

  a_vote_agree :
  assert property (@(posedge clk) disable iff (!rst_n || upsets) !seq_ctl_err && !seq_rec_vote_err);

  a_vote_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || upsets) !seq_vote_fix);

  // Reset in the first cycle
  bit run_started;

  initial run_started = 1'b0;

  always @(posedge clk) run_started <= 1'b1;

  a_reset_first :
  assert property (@(posedge clk) !run_started |-> !rst_n);

  wire block_idle = seq_slots_used == 4'd0 && seq_cq_cnt_q == 3'd0 && !seq_iss_valid &&
      !seq_alloc_valid && !seq_afill_valid && !seq_bfill_valid && !seq_cfill_valid &&
      !seq_cred_take;

  c_reset_idle :
  cover property (@(posedge clk) $rose(rst_n) && block_idle);

endmodule

bind erm_seq erm_seq_sva #(.VARIANT(VARIANT)) u_erm_seq_sva (.*);

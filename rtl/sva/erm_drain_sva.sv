// Bound checker for erm_drain

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_drain_sva #(
    parameter integer LANES  = 16,
    parameter integer LANE_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic       chk_hacc_valid,
    input logic       chk_hacc_live,
    input logic       chk_hacc_poison,
    input logic [3:0] chk_hacc_slot,
    input logic [2:0] chk_hacc_row,
    input logic       chk_hacc_ok,

    input logic       seq_alloc_valid,
    input logic [3:0] seq_alloc_slot,
    input logic [3:0] seq_alloc_rows,

    input logic [6:0] drn_cred_avail,
    input logic       seq_cred_take,
    input logic [3:0] seq_cred_num,

    input logic       drn_rec_det,
    input logic [3:0] drn_rec_type,
    input logic [3:0] drn_exp_slot,
    input logic [2:0] drn_exp_row,

    input logic         m_r_tvalid,
    input logic         m_r_tready,
    input logic [511:0] m_r_tdata,
    input logic [ 80:0] m_r_tuser,
    input logic         m_r_tlast,

    input logic       drn_retire_valid,
    input logic [3:0] drn_retire_slot,
    input logic       drn_retire_poison,
    input logic       drn_fifo_err,
    input logic       drn_state_err,
    input logic       drn_vote_fix,

    // Internal state
    input logic       drn_ctl_err,
    input logic       drn_acc_a2,
    input logic       drn_match_a2,
    input logic       drn_hol_fire,
    input logic       drn_take_a2,
    input logic       drn_exp_unissued,
    input logic       drn_exp_at_next,
    input logic [3:0] drn_open_cnt,
    input logic [3:0] drn_live_cnt,
    input logic       drn_ins_done_a2,
    input logic       drn_hol_err,
    input logic       chk_harr_valid,
    input logic       chk_harr_live,
    input logic       chk_harr_poison,
    input logic       chk_harr_ok,
    input logic       drn_failed_in,
    input logic       drn_fail_a2,
    input logic       drn_byp,
    input logic       drn_ram_we,
    input logic       drn_ram_re,
    input logic [6:0] drn_ram_cnt,
    input logic       drn_rd_valid,
    input logic       drn_rd_take,

    // Proof twins
    input logic [             7:0] seq_alloc_tag,
    input logic [LANES*LANE_W-1:0] drn_data_a2,
    input logic                    drn_poison_a2,

    // Output side walk and the voted retire fields of each copy
    input logic        drn_err_rd,
    input logic [20:0] drn_meta_rd,
    input logic [ 3:0] drn_ld_slot,
    input logic [ 2:0] drn_ld_row,
    input logic [ 7:0] drn_tag_ld,
    input logic        drn_last_ld,
    input logic        drn_ret_last,
    input logic [11:0] drn_ret_a,
    input logic [11:0] drn_ret_b,
    input logic [11:0] drn_ret_c
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DATA_W = LANES * LANE_W;
  localparam logic [6:0] FIFO_ROWS = ERM_FIFO_ROWS[6:0];
  localparam logic [7:0] FIFO_ROWS_W = ERM_FIFO_ROWS[7:0];
  localparam logic [3:0] SLOTS = ERM_SLOTS[3:0];
  localparam logic [3:0] ROWS_MAX = ERM_ROWS_MAX[3:0];
  localparam logic [3:0] TYPE_LOST = ERM_CHK_LOST[3:0];
  localparam logic [3:0] TYPE_PPAR = ERM_CHK_PPAR[3:0];
  localparam logic [3:0] TYPE_FLGPAR = ERM_CHK_FLGPAR[3:0];
  localparam integer R_PAR_W = ERM_R_W / 8;
  localparam integer META_LAST = ERM_RU_META_W;
  localparam integer META_SLOT_LSB = META_LAST + 1;

  logic [7:0] sva_stored;
  logic [7:0] sva_cred_next;

  assign sva_stored = 8'(drn_ram_cnt) + 8'(drn_rd_valid) + 8'(m_r_tvalid);
  assign sva_cred_next = 8'(drn_cred_avail) + 8'(m_r_tvalid && m_r_tready) -
      (seq_cred_take ? 8'(seq_cred_num) : 8'd0);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Last beat taken
  logic [3:0] sva_flags_prev;
  logic [2:0] sva_row_prev;
  logic sva_in_ins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_flags_prev <= 4'd0;
      sva_row_prev <= 3'd0;
      sva_in_ins <= 1'b0;
    end else if (m_r_tvalid && m_r_tready) begin
      sva_flags_prev <= m_r_tuser[ERM_RU_FLAGS_LSB+:4];
      sva_row_prev <= m_r_tuser[ERM_RU_ROW_LSB+:3];
      sva_in_ins <= !m_r_tlast;
    end
  end

  // Sequencer and checker side, as the drain proof assumes them. Slots are
  // allocated in order while one is free, credits are taken only for rows
  // still outstanding, and the expected row is presented only for an
  // instruction allocated and not yet taken, whose credits were taken.
  logic [3:0] sva_alloc_slot;
  logic [7:0] sva_ins_alloc;
  logic [7:0] sva_ins_taken;
  logic [7:0] sva_ins_out;
  logic [7:0] sva_cred_out;
  logic [3:0] sva_slot_rows[SLOTS];

  wire sva_hacc_match = chk_hacc_valid && chk_hacc_live && chk_hacc_ok &&
      chk_hacc_slot == drn_exp_slot && chk_hacc_row == drn_exp_row;
  wire sva_take_last = {1'b0, drn_exp_row} == sva_slot_rows[drn_exp_slot] - 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_alloc_slot <= 4'd0;
      sva_ins_alloc <= 8'd0;
      sva_ins_taken <= 8'd0;
      sva_ins_out <= 8'd0;
      sva_cred_out <= 8'd0;
      for (int i = 0; i < SLOTS; i++) sva_slot_rows[i] <= 4'd1;
    end else begin
      if (seq_alloc_valid) begin
        sva_alloc_slot <= (sva_alloc_slot == SLOTS - 4'd1) ? 4'd0 : sva_alloc_slot + 4'd1;
        sva_ins_alloc <= sva_ins_alloc + 8'd1;
        sva_slot_rows[seq_alloc_slot] <= seq_alloc_rows;
      end
      if (drn_take_a2 && sva_take_last) sva_ins_taken <= sva_ins_taken + 8'd1;
      if (drn_retire_valid) sva_ins_out <= sva_ins_out + 8'd1;
      sva_cred_out <= sva_cred_out + (seq_cred_take ? 8'(seq_cred_num) : 8'd0) - 8'(drn_take_a2);
    end
  end

  a_alloc_order :
  assert property (seq_alloc_valid |->
      seq_alloc_slot == sva_alloc_slot && sva_ins_alloc - sva_ins_out < 8'(SLOTS));

  a_cred_take_legal :
  assert property (seq_cred_take |-> seq_cred_num != 4'd0 && seq_cred_num <= ROWS_MAX);

  a_hacc_allocated :
  assert property (sva_hacc_match |-> sva_ins_alloc != sva_ins_taken && sva_cred_out != 8'd0);

  c_alloc_last_free :
  cover property (seq_alloc_valid && sva_ins_alloc - sva_ins_out == 8'(SLOTS) - 8'd1);

  c_cred_take_all :
  cover property (seq_cred_take && 7'(seq_cred_num) == drn_cred_avail);

  c_hacc_last_credit :
  cover property (sva_hacc_match && sva_cred_out == 8'd1 && drn_acc_a2);

  // Result port handshake
  a_r_hold :
  assert property (m_r_tvalid && !m_r_tready |=> (warm >= 1 |-> m_r_tvalid));

  a_r_stable :
  assert property (m_r_tvalid && !m_r_tready |=> (warm >= 1 |-> $stable(
      m_r_tdata
  ) && $stable(
      m_r_tuser
  ) && $stable(
      m_r_tlast
  )));

  a_r_reset_low :
  assert property (disable iff (1'b0) !rst_n |=> !m_r_tvalid);

  // TUSER and TLAST read zero from reset to the first beat
  logic sva_beat_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_beat_seen <= 1'b0;
    else if (m_r_tvalid) sva_beat_seen <= 1'b1;
  end

  a_r_reset_zero :
  assert property (disable iff (1'b0) !rst_n |=> m_r_tuser == '0 && !m_r_tlast);

  a_r_idle_zero :
  assert property (!sva_beat_seen && !m_r_tvalid |-> m_r_tuser == '0 && !m_r_tlast);

  a_r_poison_zero :
  assert property (m_r_tvalid && m_r_tuser[ERM_RU_POISON_BIT] |-> m_r_tdata == '0);

  // Even port parity
  logic [R_PAR_W-1:0] sva_dpar;

  for (genvar byte_idx = 0; byte_idx < R_PAR_W; byte_idx++) begin : g_dpar
    assign sva_dpar[byte_idx] = ^m_r_tdata[8*byte_idx+:8];
  end

  a_r_upar :
  assert property (m_r_tvalid |->
      m_r_tuser[ERM_RU_UPAR_BIT] == ^{m_r_tuser[ERM_RU_META_W-1:0], m_r_tlast});

  a_r_dpar :
  assert property (m_r_tvalid |-> m_r_tuser[ERM_RU_DPAR_LSB+:R_PAR_W] == sva_dpar);

  if (DATA_W < ERM_R_W) begin : g_pad
    a_r_pad_zero :
    assert property (m_r_tvalid |-> m_r_tdata[ERM_R_W-1:DATA_W] == '0);
  end

  // Result FIFO
  a_fifo_no_underflow :
  assert property (drn_ram_re |-> drn_ram_cnt != 0);

  a_fifo_no_overflow :
  assert property (drn_ram_we && !drn_ram_re && !drn_byp |-> drn_ram_cnt < FIFO_ROWS);

  a_fifo_count :
  assert property (drn_ram_cnt <= FIFO_ROWS);

  a_fifo_bypass_empty :
  assert property (drn_byp |-> drn_ram_cnt == 0 && !drn_rd_valid);

  a_fifo_rd_order :
  assert property (drn_rd_valid && !drn_rd_take |=> (warm >= 1 |-> drn_rd_valid));

  // Credits
  a_cred_bound :
  assert property (drn_cred_avail <= FIFO_ROWS);

  a_cred_take_covered :
  assert property (seq_cred_take |-> 7'(seq_cred_num) <= drn_cred_avail);

  a_cred_next_bound :
  assert property (sva_cred_next <= FIFO_ROWS_W);

  a_cred_cover_storage :
  assert property (sva_stored + 8'(drn_cred_avail) <= FIFO_ROWS_W);

  // Acceptance
  a_acc_expected :
  assert property (drn_acc_a2 |->
      chk_hacc_valid && chk_hacc_live && chk_hacc_ok &&
      chk_hacc_slot == drn_exp_slot && chk_hacc_row == drn_exp_row);

  a_acc_failed_poisoned :
  assert property (drn_acc_a2 && drn_fail_a2 |-> chk_hacc_poison);

  a_acc_no_record :
  assert property (warm >= 1 && drn_acc_a2 && !chk_hacc_poison |-> !$past(drn_rec_det));

  // A timeout never meets an acceptance, and only a row already issued
  // can time out
  a_hol_alone :
  assert property (drn_hol_fire |-> !drn_acc_a2 && !drn_exp_unissued);

  a_hol_take :
  assert property (drn_take_a2 == (drn_acc_a2 || drn_hol_fire));

  a_hol_reported :
  assert property (drn_hol_fire |=> (warm >= 1 |-> drn_hol_err));

  // Every instruction the drain finishes was started by a credit take, and
  // every started one holds a slot until it retires
  a_live_bound :
  assert property (drn_live_cnt <= SLOTS);

  a_open_live :
  assert property (drn_open_cnt <= drn_live_cnt);

  a_open_started :
  assert property (drn_ins_done_a2 && !seq_cred_take |-> drn_open_cnt != 0);

  a_hol_exp_moves :
  assert property (drn_hol_fire |=> (warm >= 1 |-> !$stable({drn_exp_slot, drn_exp_row})));

  // Orphan rows get a record
  a_orphan_record :
  assert property (chk_harr_valid && chk_harr_live && chk_harr_ok && !chk_harr_poison &&
      drn_failed_in |=> (warm >= 1 |-> drn_rec_det));

  a_exp_slot_range :
  assert property (drn_exp_slot < SLOTS);

  a_alloc_legal :
  assert property (seq_alloc_valid |->
      seq_alloc_slot < SLOTS && seq_alloc_rows != 0 && seq_alloc_rows <= ROWS_MAX);

  // Records and retire
  a_rec_type :
  assert property (drn_rec_det |->
      drn_rec_type == TYPE_LOST || drn_rec_type == TYPE_PPAR ||
      drn_rec_type == TYPE_FLGPAR);

  a_retire_last :
  assert property (drn_retire_valid |-> m_r_tvalid && m_r_tready && m_r_tlast);

  a_retire_taken :
  assert property (m_r_tvalid && m_r_tready && m_r_tlast |-> drn_retire_valid);

  // Slots retire in allocation order
  logic [3:0] sva_retire_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_retire_slot <= 4'd0;
    else if (drn_retire_valid)
      sva_retire_slot <= (sva_retire_slot == SLOTS - 4'd1) ? 4'd0 : sva_retire_slot + 4'd1;
  end

  a_retire_slot :
  assert property (drn_retire_valid |-> drn_retire_slot == sva_retire_slot);

  // The voted TLAST of the output register matches the port, and the output
  // side walk matches every beat that passed its check
  a_ret_last_port :
  assert property (drn_ret_last == (m_r_tvalid && m_r_tlast));

  a_ld_walk_fifo :
  assert property (drn_rd_take && !drn_err_rd |->
      drn_meta_rd[META_SLOT_LSB+:4] == drn_ld_slot &&
      drn_meta_rd[ERM_RU_ROW_LSB+:3] == drn_ld_row &&
      drn_meta_rd[ERM_RU_TAG_LSB+:8] == drn_tag_ld && drn_meta_rd[META_LAST] == drn_last_ld);

  a_ld_walk_bypass :
  assert property (drn_byp |-> drn_ld_slot == drn_exp_slot && drn_ld_row == drn_exp_row);

  // Retire copies report repairs
  a_ret_copies_fix :
  assert property (drn_ret_a != drn_ret_b || drn_ret_a != drn_ret_c |=> (warm >= 1 |->
      drn_vote_fix));

  a_retire_poison :
  assert property (drn_retire_valid && m_r_tuser[ERM_RU_POISON_BIT] |-> drn_retire_poison);

  // Row order and flag growth
  a_r_row_order :
  assert property (m_r_tvalid && m_r_tready |->
      m_r_tuser[ERM_RU_ROW_LSB+:3] == (sva_in_ins ? sva_row_prev + 3'd1 : 3'd0));

  a_r_flags_grow :
  assert property (m_r_tvalid && m_r_tready && sva_in_ins |->
      (m_r_tuser[ERM_RU_FLAGS_LSB+:4] & sva_flags_prev) == sva_flags_prev);

  // Vote-fix pulses
  a_vote_fix_exact :
  assert property (warm >= 1 |-> drn_vote_fix == $past(drn_ctl_err));

  a_fifo_err_beat :
  assert property (drn_fifo_err |-> m_r_tvalid && m_r_tuser[ERM_RU_POISON_BIT]);

  // A slot table parity error is reported once for every row it poisoned
  a_state_err_accept :
  assert property (warm >= 1 && drn_state_err |-> $past(drn_acc_a2));

  // Covers
  c_bypass :
  cover property (drn_byp);

  c_fifo_path :
  cover property (drn_rd_take);

  c_fifo_full :
  cover property (sva_stored == FIFO_ROWS_W);

  c_stall :
  cover property (m_r_tvalid && !m_r_tready);

  c_back_to_back :
  cover property (m_r_tvalid && m_r_tready ##1 m_r_tvalid && m_r_tready ##1 m_r_tvalid && m_r_tready
      && warm >= 2);

  c_poisoned_beat :
  cover property (m_r_tvalid && m_r_tready && m_r_tuser[ERM_RU_POISON_BIT]);

  c_lost_record :
  cover property (drn_rec_det && drn_rec_type == TYPE_LOST);

  c_ppar_record :
  cover property (drn_rec_det && drn_rec_type == TYPE_PPAR);

  c_flgpar_record :
  cover property (drn_rec_det && drn_rec_type == TYPE_FLGPAR);

  c_failed_dropped :
  cover property (drn_match_a2 && drn_fail_a2 && !chk_hacc_poison);

  c_failed_poisoned :
  cover property (drn_acc_a2 && drn_fail_a2);

  c_fifo_err :
  cover property (drn_fifo_err);

  c_fifo_err_flags :
  cover property (drn_fifo_err && sva_in_ins && m_r_tuser[ERM_RU_FLAGS_LSB+:4] != 4'd0);

  c_ctl_err :
  cover property (drn_ctl_err);

  c_retire_repaired :
  cover property (drn_retire_valid && (drn_ret_a != drn_ret_b || drn_ret_a != drn_ret_c));

  c_retire_poisoned :
  cover property (drn_retire_valid && drn_retire_poison);

  c_hol_fire :
  cover property (drn_hol_fire);

  // A lost row 0 of the oldest slot with the issue pointer wrapped onto it
  c_hol_at_next :
  cover property (drn_hol_fire && drn_exp_at_next);

  // Twins of the drain proof

  // Reference acceptance pointer and the beats taken, in order, with the row,
  // slot and tag they were taken for
  localparam int TWIN_DEPTH = 128;

  logic [7:0] twin_tag[SLOTS];
  logic [3:0] twin_rows[SLOTS];
  logic [3:0] twin_slot;
  logic [2:0] twin_row;
  logic [6:0] twin_wr;
  logic [6:0] twin_rd;
  logic [7:0] twin_cred_out;

  logic [DATA_W-1:0] twin_data[TWIN_DEPTH];
  logic twin_poison[TWIN_DEPTH];
  logic [3:0] twin_beat_slot[TWIN_DEPTH];
  logic [2:0] twin_beat_row[TWIN_DEPTH];
  logic [7:0] twin_beat_tag[TWIN_DEPTH];
  logic twin_beat_last[TWIN_DEPTH];

  wire twin_last = {1'b0, twin_row} == twin_rows[twin_slot] - 4'd1;
  wire twin_out = m_r_tvalid && m_r_tready;
  wire [6:0] twin_held = twin_wr - twin_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_slot <= 4'd0;
      twin_row <= 3'd0;
      twin_wr <= 7'd0;
      twin_rd <= 7'd0;
      twin_cred_out <= 8'd0;
      for (int i = 0; i < SLOTS; i++) begin
        twin_tag[i]  <= 8'd0;
        twin_rows[i] <= 4'd1;
      end
    end else begin
      if (seq_alloc_valid) begin
        twin_tag[seq_alloc_slot]  <= seq_alloc_tag;
        twin_rows[seq_alloc_slot] <= seq_alloc_rows;
      end

      if (drn_take_a2) begin
        twin_data[twin_wr] <= drn_data_a2;
        twin_poison[twin_wr] <= drn_poison_a2;
        twin_beat_slot[twin_wr] <= twin_slot;
        twin_beat_row[twin_wr] <= twin_row;
        twin_beat_tag[twin_wr] <= twin_tag[twin_slot];
        twin_beat_last[twin_wr] <= twin_last;
        twin_wr <= twin_wr + 7'd1;
        if (twin_last) begin
          twin_slot <= (twin_slot == SLOTS - 4'd1) ? 4'd0 : twin_slot + 4'd1;
          twin_row  <= 3'd0;
        end else begin
          twin_row <= twin_row + 3'd1;
        end
      end

      if (twin_out) twin_rd <= twin_rd + 7'd1;

      twin_cred_out <= twin_cred_out + (seq_cred_take ? 8'(seq_cred_num) : 8'd0) - 8'(drn_take_a2);
    end
  end

  // Expected row walk
  a_exp_pointer :
  assert property (drn_exp_slot == twin_slot && drn_exp_row == twin_row);

  // Beats held are beats taken less beats sent, and with the credits out and
  // available they add up to the FIFO rows exactly
  a_stored_exact :
  assert property (sva_stored == 8'(twin_held));

  a_cred_sum :
  assert property (8'(drn_cred_avail) + twin_cred_out + sva_stored == FIFO_ROWS_W);

  // Every beat leaves in its own place with its row, slot, tag and data, or
  // with zero data and poison
  a_beat_fields :
  assert property (m_r_tvalid |->
      m_r_tuser[ERM_RU_ROW_LSB+:3] == twin_beat_row[twin_rd] &&
      m_r_tuser[ERM_RU_TAG_LSB+:8] == twin_beat_tag[twin_rd] &&
      m_r_tlast == twin_beat_last[twin_rd]);

  a_retire_exact :
  assert property (drn_retire_valid == (twin_out && m_r_tlast));

  a_beat_slot :
  assert property (drn_retire_valid |-> drn_retire_slot == twin_beat_slot[twin_rd]);

  a_beat_data :
  assert property (m_r_tvalid && !m_r_tuser[ERM_RU_POISON_BIT] |->
      m_r_tdata[DATA_W-1:0] == twin_data[twin_rd] && !twin_poison[twin_rd]);

  c_beat_data_fifo :
  cover property (drn_rd_take && !m_r_tuser[ERM_RU_POISON_BIT]);

  // Without an upset the copies agree and the vote never repairs. Tests that
  // upset voted copies with the checkers on pass +erm_upsets, because there a
  // repair is the outcome they check.
  bit upsets;
  initial upsets = $test$plusargs("erm_upsets");

  a_vote_quiet :
  assert property (disable iff (!rst_n || upsets) !drn_ctl_err && !drn_vote_fix);

  // Reset in the first cycle
  bit run_started;

  initial run_started = 1'b0;

  always @(posedge clk) run_started <= 1'b1;

  // These two look at the reset itself, so they are never disabled
  a_reset_first :
  assert property (disable iff (1'b0) !run_started |-> !rst_n);

  wire block_idle = !m_r_tvalid && !drn_rd_valid && drn_ram_cnt == 7'd0 && drn_open_cnt == 4'd0 &&
      drn_live_cnt == 4'd0 && drn_cred_avail == FIFO_ROWS && !drn_retire_valid;

  c_reset_idle :
  cover property (disable iff (1'b0) $rose(rst_n) && block_idle);

endmodule

bind erm_drain erm_drain_sva #(
    .LANES (LANES),
    .LANE_W(LANE_W)
) u_erm_drain_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .chk_hacc_valid   (chk_hacc_valid),
    .chk_hacc_live    (chk_hacc_live),
    .chk_hacc_poison  (chk_hacc_poison),
    .chk_hacc_slot    (chk_hacc_slot),
    .chk_hacc_row     (chk_hacc_row),
    .chk_hacc_ok      (chk_hacc_ok),
    .seq_alloc_valid  (seq_alloc_valid),
    .seq_alloc_slot   (seq_alloc_slot),
    .seq_alloc_rows   (seq_alloc_rows),
    .drn_cred_avail   (drn_cred_avail),
    .seq_cred_take    (seq_cred_take),
    .seq_cred_num     (seq_cred_num),
    .drn_rec_det      (drn_rec_det),
    .drn_rec_type     (drn_rec_type),
    .drn_exp_slot     (drn_exp_slot),
    .drn_exp_row      (drn_exp_row),
    .m_r_tvalid       (m_r_tvalid),
    .m_r_tready       (m_r_tready),
    .m_r_tdata        (m_r_tdata),
    .m_r_tuser        (m_r_tuser),
    .m_r_tlast        (m_r_tlast),
    .drn_retire_valid (drn_retire_valid),
    .drn_retire_slot  (drn_retire_slot),
    .drn_retire_poison(drn_retire_poison),
    .drn_fifo_err     (drn_fifo_err),
    .drn_state_err    (drn_state_err),
    .drn_vote_fix     (drn_vote_fix),
    .drn_ctl_err      (drn_ctl_err),
    .drn_acc_a2       (drn_acc_a2),
    .drn_match_a2     (drn_match_a2),
    .drn_hol_fire     (drn_hol_fire),
    .drn_take_a2      (drn_take_a2),
    .drn_exp_unissued (drn_exp_unissued),
    .drn_exp_at_next  (drn_exp_at_next),
    .drn_open_cnt     (drn_open_cnt),
    .drn_live_cnt     (drn_live_cnt),
    .drn_ins_done_a2  (drn_ins_done_a2),
    .drn_hol_err      (drn_hol_err),
    .chk_harr_valid   (chk_harr_valid),
    .chk_harr_live    (chk_harr_live),
    .chk_harr_poison  (chk_harr_poison),
    .chk_harr_ok      (chk_harr_ok),
    .drn_failed_in    (drn_failed_in),
    .drn_fail_a2      (drn_fail_a2),
    .drn_byp          (drn_byp),
    .drn_ram_we       (drn_ram_we),
    .drn_ram_re       (drn_ram_re),
    .drn_ram_cnt      (drn_ram_cnt),
    .drn_rd_valid     (drn_rd_valid),
    .drn_rd_take      (drn_rd_take),
    .seq_alloc_tag    (seq_alloc_tag),
    .drn_data_a2      (drn_data_a2),
    .drn_poison_a2    (drn_poison_a2),
    .drn_err_rd       (drn_err_rd),
    .drn_meta_rd      (drn_meta_rd),
    .drn_ld_slot      (drn_ld_slot_q),
    .drn_ld_row       (drn_ld_row_q),
    .drn_tag_ld       (drn_tag_ld),
    .drn_last_ld      (drn_last_ld),
    .drn_ret_last     (drn_ret_last),
    .drn_ret_a        (drn_ctl_a_q[CTL_W-1-:RET_W]),
    .drn_ret_b        (drn_ctl_b_q[CTL_W-1-:RET_W]),
    .drn_ret_c        (drn_ctl_c_q[CTL_W-1-:RET_W])
);

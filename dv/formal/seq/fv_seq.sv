// Sequencer slot ownership, acceptance order and issue progress
module fv_seq #(
    parameter integer CREDITS = 64,
    parameter integer STALL_MAX = 8,
    parameter [4:0] CHECKS = 5'b11111
) (
    input wire clk,
    input wire rst_n,

    input wire       seq_cmd_valid,
    input wire [3:0] fv_cmd_fmt,
    input wire [2:0] fv_cmd_rep,
    input wire [4:0] fv_cmd_modes,
    input wire       fv_cmd_bt,
    input wire       fv_cmd_mx,
    input wire [7:0] fv_cmd_tag,

    input wire sbuf_adone,
    input wire sbuf_abad,
    input wire sbuf_bdone,
    input wire sbuf_bbad,
    input wire sbuf_cdone,
    input wire sbuf_cbad,

    input wire fv_cred_return,
    input wire fv_retire,
    input wire fv_watch
);

  `include "erm_dpas_defs.vh"

  localparam integer COUNT_W = 6;
  localparam integer CRED_W = 8;
  localparam [ERM_SLOT_W-1:0] SLOT_LAST = ERM_SLOTS - 1;
  localparam [CRED_W-1:0] CRED_FULL = CREDITS;

  // Commands are built from their fields with the reserved bits clear. A free
  // 64-bit word made the queue parity tree dominate the solver time.
  wire [63:0] seq_cmd_data = {
    {(64 - ERM_CMD_TAG_LSB - ERM_TAG_W) {1'b0}},
    fv_cmd_tag,
    fv_cmd_mx,
    fv_cmd_bt,
    1'b0,
    fv_cmd_modes,
    1'b0,
    fv_cmd_rep,
    fv_cmd_fmt
  };

  wire seq_cmd_ready;
  wire seq_afill_valid;
  wire [3:0] seq_afill_slot;
  wire [7:0] seq_afill_tag;
  wire [3:0] seq_afill_beats;
  wire seq_bfill_valid;
  wire [3:0] seq_bfill_slot;
  wire [7:0] seq_bfill_tag;
  wire [3:0] seq_bfill_beats;
  wire seq_bfill_bt;
  wire seq_cfill_valid;
  wire [3:0] seq_cfill_slot;
  wire [7:0] seq_cfill_tag;
  wire [3:0] seq_cfill_beats;
  wire seq_alloc_valid;
  wire [3:0] seq_alloc_slot;
  wire [3:0] seq_alloc_rows;
  wire [7:0] seq_alloc_tag;
  wire [79:0] seq_slot_tags;
  wire [6:0] drn_cred_avail;
  wire seq_cred_take;
  wire [3:0] seq_cred_num;
  wire seq_iss_valid;
  wire [3:0] seq_iss_slot;
  wire [2:0] seq_iss_row;
  wire [7:0] seq_iss_isn;
  wire seq_iss_poison;
  wire seq_iss_czero;
  wire seq_next_valid;
  wire [3:0] seq_next_slot;
  wire [2:0] seq_next_row;
  wire [51:0] seq_sb;
  wire drn_retire_valid;
  wire [3:0] drn_retire_slot;
  wire seq_idle;
  wire [3:0] seq_slots_used;
  wire seq_illegal_evt;
  wire seq_state_err;
  wire seq_vote_fix;

  erm_seq #(
      .VARIANT(ERM_VARIANT_LP)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_cmd_valid     (seq_cmd_valid),
      .seq_cmd_ready     (seq_cmd_ready),
      .seq_cmd_data      (seq_cmd_data),
      .reg_enable        (1'b1),
      .seq_afill_valid   (seq_afill_valid),
      .seq_afill_slot    (seq_afill_slot),
      .seq_afill_tag     (seq_afill_tag),
      .seq_afill_beats   (seq_afill_beats),
      .sbuf_adone        (sbuf_adone),
      .sbuf_abad         (sbuf_abad),
      .seq_bfill_valid   (seq_bfill_valid),
      .seq_bfill_slot    (seq_bfill_slot),
      .seq_bfill_tag     (seq_bfill_tag),
      .seq_bfill_beats   (seq_bfill_beats),
      .seq_bfill_bt      (seq_bfill_bt),
      .sbuf_bdone        (sbuf_bdone),
      .sbuf_bbad         (sbuf_bbad),
      .seq_cfill_valid   (seq_cfill_valid),
      .seq_cfill_slot    (seq_cfill_slot),
      .seq_cfill_tag     (seq_cfill_tag),
      .seq_cfill_beats   (seq_cfill_beats),
      .sbuf_cdone        (sbuf_cdone),
      .sbuf_cbad         (sbuf_cbad),
      .seq_alloc_valid   (seq_alloc_valid),
      .seq_alloc_slot    (seq_alloc_slot),
      .seq_alloc_rows    (seq_alloc_rows),
      .seq_alloc_tag     (seq_alloc_tag),
      .seq_slot_tags     (seq_slot_tags),
      .drn_cred_avail    (drn_cred_avail),
      .seq_cred_take     (seq_cred_take),
      .seq_cred_num      (seq_cred_num),
      .seq_iss_valid     (seq_iss_valid),
      .seq_iss_slot      (seq_iss_slot),
      .seq_iss_row       (seq_iss_row),
      .seq_iss_isn       (seq_iss_isn),
      .seq_iss_poison    (seq_iss_poison),
      .seq_iss_czero     (seq_iss_czero),
      .seq_sb            (seq_sb),
      .chk_restart_valid (1'b0),
      .chk_restart_slot  (4'd0),
      .chk_restart_row   (3'd0),
      .chk_restart_poison(1'b0),
      .seq_next_valid    (seq_next_valid),
      .seq_next_slot     (seq_next_slot),
      .seq_next_row      (seq_next_row),
      .drn_retire_valid  (drn_retire_valid),
      .drn_retire_slot   (drn_retire_slot),
      .seq_idle          (seq_idle),
      .seq_slots_used    (seq_slots_used),
      .seq_illegal_evt   (seq_illegal_evt),
      .seq_state_err     (seq_state_err),
      .seq_vote_fix      (seq_vote_fix)
  );

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @* begin
    assume (rst_n == !fv_first);
  end

  function [ERM_SLOT_W-1:0] fv_slot_inc;
    input [ERM_SLOT_W-1:0] slot;
    begin
      fv_slot_inc = (slot == SLOT_LAST) ? {ERM_SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  // LP decode of the command word: formats 0 to 7 and 10, and no mx with
  // BF16, FP16 or INT4. The harness sets no reserved bit.
  wire fv_fmt_ok = fv_cmd_fmt <= 4'd7 || fv_cmd_fmt == 4'd10;
  wire fv_mx_bad = fv_cmd_mx && (fv_cmd_fmt == 4'd0 || fv_cmd_fmt == 4'd1 || fv_cmd_fmt == 4'd5);
  wire fv_cmd_illegal = !fv_fmt_ok || fv_mx_bad;

  // Reference slot queue. Each slot keeps the number of the command that
  // owns it, its row count, its operands and how many rows have issued.
  reg [ERM_SLOTS-1:0] fv_owned;
  reg [COUNT_W-1:0] fv_owner[0:ERM_SLOTS-1];
  reg [3:0] fv_rows[0:ERM_SLOTS-1];
  reg [ERM_SLOTS-1:0] fv_has_a;
  reg [ERM_SLOTS-1:0] fv_has_b;
  reg [ERM_SLOTS-1:0] fv_has_c;
  reg [ERM_SLOTS-1:0] fv_paid;
  reg [3:0] fv_issued[0:ERM_SLOTS-1];

  reg [ERM_SLOT_W-1:0] fv_alloc_slot;
  reg [ERM_SLOT_W-1:0] fv_head_slot;
  reg [ERM_SLOT_W-1:0] fv_iss_slot;
  reg [ERM_ROW_W-1:0] fv_iss_row;
  reg [COUNT_W-1:0] fv_cmd_count;
  reg [COUNT_W-1:0] fv_alloc_count;
  reg [COUNT_W-1:0] fv_start_count;
  reg [CRED_W-1:0] fv_cred;
  reg [ERM_ROWS_MAX:0] fv_stall;
  reg [7:0] fv_czero_queue;
  reg [7:0] fv_bt_queue;
  reg [7:0] fv_mx_queue;
  reg [7:0] fv_illegal_queue;
  reg [ERM_SLOTS-1:0] fv_bt;
  reg [ERM_SLOTS-1:0] fv_mx;

  wire fv_cmd_fire = seq_cmd_valid & seq_cmd_ready;
  wire fv_adone = sbuf_adone & seq_afill_valid;
  wire fv_bdone = sbuf_bdone & seq_bfill_valid;
  wire fv_cdone = sbuf_cdone & seq_cfill_valid;

  wire [3:0] fv_iss_rows = fv_rows[fv_iss_slot];
  wire fv_iss_last = {1'b0, fv_iss_row} == fv_iss_rows - 4'd1;
  wire [3:0] fv_head_rows = fv_rows[fv_head_slot];
  wire fv_head_done = fv_owned[fv_head_slot] && fv_issued[fv_head_slot] == fv_head_rows;

  // The drain returns credits for beats it was given and retires the oldest
  // slot once all its rows have issued
  assign drn_cred_avail   = fv_cred[6:0];
  assign drn_retire_valid = fv_retire & fv_head_done;
  assign drn_retire_slot  = fv_head_slot;

  always @* begin
    if (fv_cred_return) begin
      assume (fv_cred < CRED_FULL);
    end
  end

  integer slot_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_owned <= {ERM_SLOTS{1'b0}};
      fv_has_a <= {ERM_SLOTS{1'b0}};
      fv_has_b <= {ERM_SLOTS{1'b0}};
      fv_has_c <= {ERM_SLOTS{1'b0}};
      fv_paid <= {ERM_SLOTS{1'b0}};
      fv_alloc_slot <= {ERM_SLOT_W{1'b0}};
      fv_head_slot <= {ERM_SLOT_W{1'b0}};
      fv_iss_slot <= {ERM_SLOT_W{1'b0}};
      fv_iss_row <= {ERM_ROW_W{1'b0}};
      fv_cmd_count <= {COUNT_W{1'b0}};
      fv_alloc_count <= {COUNT_W{1'b0}};
      fv_start_count <= {COUNT_W{1'b0}};
      fv_cred <= CRED_FULL;
      for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin
        fv_owner[slot_idx]  <= {COUNT_W{1'b0}};
        fv_rows[slot_idx]   <= 4'd1;
        fv_issued[slot_idx] <= 4'd0;
      end
    end else begin
      if (fv_cmd_fire) begin
        fv_cmd_count <= fv_cmd_count + 1'b1;
        fv_czero_queue[fv_cmd_count[2:0]] <= seq_cmd_data[ERM_CMD_CZERO_BIT];
        fv_bt_queue[fv_cmd_count[2:0]] <= fv_cmd_bt;
        fv_mx_queue[fv_cmd_count[2:0]] <= fv_cmd_mx;
        fv_illegal_queue[fv_cmd_count[2:0]] <= fv_cmd_illegal;
      end

      if (drn_retire_valid) begin
        fv_owned[fv_head_slot] <= 1'b0;
        fv_head_slot <= fv_slot_inc(fv_head_slot);
      end

      if (seq_alloc_valid) begin
        fv_owned[fv_alloc_slot] <= 1'b1;
        fv_owner[fv_alloc_slot] <= fv_alloc_count;
        fv_rows[fv_alloc_slot] <= seq_alloc_rows;
        fv_has_a[fv_alloc_slot] <= 1'b0;
        fv_has_b[fv_alloc_slot] <= 1'b0;
        fv_has_c[fv_alloc_slot] <= fv_czero_queue[fv_alloc_count[2:0]];
        fv_bt[fv_alloc_slot] <= fv_bt_queue[fv_alloc_count[2:0]];
        fv_mx[fv_alloc_slot] <= fv_mx_queue[fv_alloc_count[2:0]];
        fv_paid[fv_alloc_slot] <= 1'b0;
        fv_issued[fv_alloc_slot] <= 4'd0;
        fv_alloc_slot <= fv_slot_inc(fv_alloc_slot);
        fv_alloc_count <= fv_alloc_count + 1'b1;
      end

      if (fv_adone) begin
        fv_has_a[seq_afill_slot] <= 1'b1;
      end
      if (fv_bdone) begin
        fv_has_b[seq_bfill_slot] <= 1'b1;
      end
      if (fv_cdone) begin
        fv_has_c[seq_cfill_slot] <= 1'b1;
      end

      if (seq_iss_valid) begin
        fv_issued[seq_iss_slot] <= {1'b0, seq_iss_row} + 4'd1;
        if (seq_iss_row == {ERM_ROW_W{1'b0}}) begin
          fv_start_count <= fv_start_count + 1'b1;
        end
        if (fv_iss_last) begin
          fv_iss_slot <= fv_slot_inc(fv_iss_slot);
          fv_iss_row  <= {ERM_ROW_W{1'b0}};
        end else begin
          fv_iss_row <= fv_iss_row + 1'b1;
        end
      end

      if (seq_cred_take) begin
        fv_paid[seq_iss_slot] <= 1'b1;
      end
      fv_cred <= fv_cred - (seq_cred_take ? {{(CRED_W - 4) {1'b0}}, seq_cred_num} :
          {CRED_W{1'b0}}) + {{(CRED_W - 1) {1'b0}}, fv_cred_return};
    end
  end

  // Watched command, its row count and tag from the command word
  reg fv_armed;
  reg fv_watched;
  reg [COUNT_W-1:0] fv_watch_count;
  reg [3:0] fv_watch_rows;
  reg [ERM_TAG_W-1:0] fv_watch_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_armed   <= 1'b1;
      fv_watched <= 1'b0;
    end else if (fv_armed && fv_watch && fv_cmd_fire) begin
      fv_armed <= 1'b0;
      fv_watched <= 1'b1;
      fv_watch_count <= fv_cmd_count;
      fv_watch_rows <= {1'b0, seq_cmd_data[ERM_CMD_REP_LSB+:ERM_CMD_REP_W]} + 4'd1;
      fv_watch_tag <= seq_cmd_data[ERM_CMD_TAG_LSB+:ERM_TAG_W];
    end
  end

  // Property groups, each task proves one group to keep the solver fast
  wire fv_on_own = rst_n && CHECKS[0];
  wire fv_on_fill = rst_n && CHECKS[1];
  wire fv_on_order = rst_n && CHECKS[2];
  wire fv_on_progress = rst_n && CHECKS[3];
  wire fv_on_vote = rst_n && CHECKS[4];

  // A slot is allocated free, in slot order, to the next command in
  // acceptance order, and is freed once. The slot count moves one cycle
  // ahead of the allocation notice.
  integer owned_idx;
  reg [3:0] fv_owned_count;

  always @* begin
    fv_owned_count = 4'd0;
    for (owned_idx = 0; owned_idx < ERM_SLOTS; owned_idx = owned_idx + 1) begin
      fv_owned_count = fv_owned_count + {3'd0, fv_owned[owned_idx]};
    end
  end

  always @* begin
    if (fv_on_own) begin
      assert (seq_slots_used == fv_owned_count + {3'd0, seq_alloc_valid});
      assert (fv_cmd_count - fv_alloc_count <= ERM_CMDQ_DEPTH + 1);
      if (seq_alloc_valid) begin
        assert (seq_alloc_slot == fv_alloc_slot);
        assert (!fv_owned[fv_alloc_slot]);
        assert (fv_alloc_count != fv_cmd_count);
      end
      if (seq_alloc_valid && fv_watched && fv_alloc_count == fv_watch_count) begin
        assert (seq_alloc_rows == fv_watch_rows);
        assert (seq_alloc_tag == fv_watch_tag);
      end
    end
  end

  // Every allocation reports the illegal event that the decode rules call
  // for, and no event comes without one
  wire fv_alloc_illegal = fv_illegal_queue[fv_alloc_count[2:0]];

  assert property (@(posedge clk) !fv_on_own || seq_illegal_evt == (seq_alloc_valid && fv_alloc_illegal));

  // Fill pointers name owned slots that still lack the operand
  always @* begin
    if (fv_on_fill) begin
      if (seq_afill_valid) begin
        assert (fv_owned[seq_afill_slot] && !fv_has_a[seq_afill_slot]);
      end
      if (seq_bfill_valid) begin
        assert (fv_owned[seq_bfill_slot] && !fv_has_b[seq_bfill_slot]);
      end
      if (seq_cfill_valid) begin
        assert (fv_owned[seq_cfill_slot] && !fv_has_c[seq_cfill_slot]);
      end
    end
  end

  // The B pointer carries bt of the command that owns its slot
  assert property (@(posedge clk) !fv_on_fill || !seq_bfill_valid || seq_bfill_bt == fv_bt[seq_bfill_slot]);

  // A valid pointer holds until its packet is done, which the operand port
  // proof assumes while a packet is open
  reg fv_past_on = 1'b0;
  reg fv_past_ahold;
  reg fv_past_bhold;
  reg fv_past_chold;
  reg [3:0] fv_past_aslot;
  reg [3:0] fv_past_bslot;
  reg [3:0] fv_past_cslot;
  reg [7:0] fv_past_atag;
  reg [7:0] fv_past_btag;
  reg [7:0] fv_past_ctag;
  reg [3:0] fv_past_abeats;
  reg [3:0] fv_past_bbeats;
  reg [3:0] fv_past_cbeats;

  always @(posedge clk) begin
    fv_past_on <= rst_n;
    fv_past_ahold <= seq_afill_valid && !sbuf_adone;
    fv_past_bhold <= seq_bfill_valid && !sbuf_bdone;
    fv_past_chold <= seq_cfill_valid && !sbuf_cdone;
    fv_past_aslot <= seq_afill_slot;
    fv_past_bslot <= seq_bfill_slot;
    fv_past_cslot <= seq_cfill_slot;
    fv_past_atag <= seq_afill_tag;
    fv_past_btag <= seq_bfill_tag;
    fv_past_ctag <= seq_cfill_tag;
    fv_past_abeats <= seq_afill_beats;
    fv_past_bbeats <= seq_bfill_beats;
    fv_past_cbeats <= seq_cfill_beats;
  end

  always @* begin
    if (fv_on_fill && fv_past_on) begin
      if (fv_past_ahold) begin
        assert (seq_afill_valid && seq_afill_slot == fv_past_aslot);
        assert (seq_afill_tag == fv_past_atag && seq_afill_beats == fv_past_abeats);
      end
      if (fv_past_bhold) begin
        assert (seq_bfill_valid && seq_bfill_slot == fv_past_bslot);
        assert (seq_bfill_tag == fv_past_btag && seq_bfill_beats == fv_past_bbeats);
      end
      if (fv_past_chold) begin
        assert (seq_cfill_valid && seq_cfill_slot == fv_past_cslot);
        assert (seq_cfill_tag == fv_past_ctag && seq_cfill_beats == fv_past_cbeats);
      end
    end
  end

  // Rows issue in slot order, so commands start in acceptance order, each
  // from an owned slot with its operands and paid credits
  always @* begin
    if (fv_on_order && seq_iss_valid) begin
      assert (seq_iss_slot == fv_iss_slot);
      assert (seq_iss_row == fv_iss_row);
      assert (fv_owned[seq_iss_slot]);
      assert (fv_paid[seq_iss_slot] || seq_cred_take);
      if (seq_iss_row == {ERM_ROW_W{1'b0}}) begin
        assert (fv_owner[seq_iss_slot] == fv_start_count);
      end
    end
    if (fv_on_order && seq_cred_take) begin
      assert (seq_iss_valid && !fv_paid[seq_iss_slot]);
      assert (seq_cred_num == fv_rows[seq_iss_slot]);
    end
  end

  // Every row carries mx of its command on the sideband two cycles after
  // issue, and a cycle without a row carries zero
  reg fv_mx_t1;
  reg fv_mx_t2;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_mx_t1 <= 1'b0;
      fv_mx_t2 <= 1'b0;
    end else begin
      fv_mx_t1 <= seq_iss_valid && fv_mx[seq_iss_slot];
      fv_mx_t2 <= fv_mx_t1;
    end
  end

  assert property (@(posedge clk) !fv_on_order || seq_sb[ERM_SB_MX] == fv_mx_t2);

  // Progress. The next row to issue is ready when its instruction has rows
  // left, its slot holds all three operands and its credits are paid or
  // available, and no more than
  // STALL_MAX cycles may pass before it issues.
  wire fv_iss_owned = fv_owned[fv_iss_slot];
  wire fv_iss_operands = fv_has_a[fv_iss_slot] && fv_has_b[fv_iss_slot] && fv_has_c[fv_iss_slot];
  wire fv_iss_credit = fv_paid[fv_iss_slot] || fv_cred >= {4'd0, fv_iss_rows};
  wire fv_iss_pending = fv_issued[fv_iss_slot] != fv_iss_rows;
  wire fv_iss_ready = fv_iss_owned && fv_iss_pending && fv_iss_operands && fv_iss_credit;

  always @(posedge clk) begin
    if (!rst_n || seq_iss_valid || !fv_iss_ready) begin
      fv_stall <= {(ERM_ROWS_MAX + 1) {1'b0}};
    end else if (fv_stall != {(ERM_ROWS_MAX + 1) {1'b1}}) begin
      fv_stall <= fv_stall + 1'b1;
    end
  end

  always @* begin
    if (fv_on_progress) begin
      assert (fv_stall <= STALL_MAX);
    end
  end

  // The three copies of the control state and of the slot records agree,
  // so with no upset the vote never reports a repair
  always @* begin
    if (fv_on_vote) begin
      assert (u_dut.seq_ctl_a_q == u_dut.seq_ctl_b_q);
      assert (u_dut.seq_ctl_a_q == u_dut.seq_ctl_c_q);
      assert (u_dut.u_slots.slt_rec_a_q == u_dut.u_slots.slt_rec_b_q);
      assert (u_dut.u_slots.slt_rec_a_q == u_dut.u_slots.slt_rec_c_q);
      assert (!seq_vote_fix);
    end
  end

  // Slot wrap, all slots owned, a retire and reallocation, back-to-back
  // commands, the longest stall, an mx row, a bt packet and an illegal
  // command
  always @* begin
    if (rst_n) begin
      cover (seq_iss_valid && seq_iss_slot == SLOT_LAST && fv_iss_last);
      cover (fv_owned_count == ERM_SLOTS);
      cover (seq_alloc_valid && fv_alloc_count == ERM_SLOTS);
      cover (seq_iss_valid && seq_iss_row == {ERM_ROW_W{1'b0}} && fv_start_count == 2);
      cover (fv_stall == 1);
      cover (seq_sb[ERM_SB_VALID] && seq_sb[ERM_SB_MX]);
      cover (seq_bfill_valid && seq_bfill_bt && sbuf_bdone);
      cover (seq_illegal_evt);
    end
  end

endmodule

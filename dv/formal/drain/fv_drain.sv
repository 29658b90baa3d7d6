// Drain accepts rows on its expected pointer and sends every accepted beat
// out once, in order, with its own data
module fv_drain #(
    parameter integer LANES = 1,
    parameter integer LANE_W = 8,
    parameter [4:0] CHECKS = 5'b11111
) (
    input wire clk,
    input wire rst_n,

    input wire                      fv_sb_valid,
    input wire [               3:0] fv_sb_slot,
    input wire [               2:0] fv_sb_row,
    input wire                      fv_sb_flip,
    input wire [  LANES*LANE_W-1:0] drn_p_in,
    input wire [LANES*LANE_W/8-1:0] fv_ppar_flip,
    input wire [               3:0] drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      fv_fpar_flip,

    input wire       chk_harr_valid,
    input wire       chk_harr_live,
    input wire [3:0] chk_harr_slot,
    input wire [2:0] chk_harr_row,
    input wire       chk_harr_ok,
    input wire       chk_harr_poison,

    input wire       chk_hacc_valid,
    input wire       chk_hacc_live,
    input wire       chk_hacc_poison,
    input wire [3:0] chk_hacc_slot,
    input wire [2:0] chk_hacc_row,
    input wire       chk_hacc_ok,

    input wire       seq_alloc_valid,
    input wire [3:0] seq_alloc_slot,
    input wire [3:0] seq_alloc_rows,
    input wire [7:0] seq_alloc_tag,

    input wire       seq_cred_take,
    input wire [3:0] seq_cred_num,
    input wire [3:0] seq_next_slot,
    input wire [2:0] seq_next_row,

    input wire m_r_tready,
    input wire fv_watch
);

  `include "erm_dpas_defs.vh"

  localparam integer DATA_W = LANES * LANE_W;
  localparam integer COUNT_W = 8;
  localparam [ERM_SLOT_W-1:0] SLOT_LAST = ERM_SLOTS - 1;
  localparam [3:0] ROWS_MAX = ERM_ROWS_MAX[3:0];
  localparam [COUNT_W-1:0] FIFO_ROWS = ERM_FIFO_ROWS[COUNT_W-1:0];

  // Arrival inputs are built with correct parity and flipped by single
  // error bits. Free parity inputs made the solver time grow several times
  // per step, and the ISN field is held at zero on both sides for the same
  // reason.
  localparam integer PAR_W = LANES * LANE_W / 8;

  wire [ERM_ISN_W-1:0] chk_harr_isn = {ERM_ISN_W{1'b0}};
  wire [ERM_SB_PAR-1:0] fv_sb_fields = {
    {(ERM_SB_PAR - ERM_SB_ISN_LSB) {1'b0}}, fv_sb_row, fv_sb_slot, fv_sb_valid
  };
  wire [51:0] drn_sb_in = {(^fv_sb_fields) ^ fv_sb_flip, fv_sb_fields};
  wire [PAR_W-1:0] drn_ppar_in;
  wire drn_fpar_in = (^{drn_flags_in, drn_failed_in}) ^ fv_fpar_flip;

  genvar byte_idx;

  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_ppar
      assign drn_ppar_in[byte_idx] = (^drn_p_in[8*byte_idx+:8]) ^ fv_ppar_flip[byte_idx];
    end
  endgenerate

  wire [  6:0] drn_cred_avail;
  wire         drn_rec_det;
  wire [  3:0] drn_rec_type;
  wire [  3:0] drn_exp_slot;
  wire [  2:0] drn_exp_row;
  wire         m_r_tvalid;
  wire [511:0] m_r_tdata;
  wire [ 80:0] m_r_tuser;
  wire         m_r_tlast;
  wire         drn_retire_valid;
  wire [  3:0] drn_retire_slot;
  wire         drn_retire_poison;
  wire [  3:0] drn_retire_flags;
  wire         drn_fifo_err;
  wire [  3:0] drn_fifo_err_slot;
  wire [  2:0] drn_fifo_err_row;
  wire         drn_state_err;
  wire         drn_hol_err;
  wire [  3:0] drn_hol_slot;
  wire [  2:0] drn_hol_row;
  wire         drn_vote_fix;
  wire         drn_empty;

  erm_drain #(
      .VARIANT(ERM_VARIANT_LP),
      .LANES  (LANES),
      .LANE_W (LANE_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .drn_sb_in        (drn_sb_in),
      .drn_p_in         (drn_p_in),
      .drn_ppar_in      (drn_ppar_in),
      .drn_flags_in     (drn_flags_in),
      .drn_failed_in    (drn_failed_in),
      .drn_fpar_in      (drn_fpar_in),
      .chk_harr_valid   (chk_harr_valid),
      .chk_harr_live    (chk_harr_live),
      .chk_harr_slot    (chk_harr_slot),
      .chk_harr_row     (chk_harr_row),
      .chk_harr_isn     (chk_harr_isn),
      .chk_harr_ok      (chk_harr_ok),
      .chk_harr_poison  (chk_harr_poison),
      .chk_hacc_valid   (chk_hacc_valid),
      .chk_hacc_live    (chk_hacc_live),
      .chk_hacc_poison  (chk_hacc_poison),
      .chk_hacc_slot    (chk_hacc_slot),
      .chk_hacc_row     (chk_hacc_row),
      .chk_hacc_ok      (chk_hacc_ok),
      .seq_alloc_valid  (seq_alloc_valid),
      .seq_alloc_slot   (seq_alloc_slot),
      .seq_alloc_rows   (seq_alloc_rows),
      .seq_alloc_tag    (seq_alloc_tag),
      .drn_cred_avail   (drn_cred_avail),
      .seq_cred_take    (seq_cred_take),
      .seq_cred_num     (seq_cred_num),
      .seq_next_slot    (seq_next_slot),
      .seq_next_row     (seq_next_row),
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
      .drn_retire_flags (drn_retire_flags),
      .drn_fifo_err     (drn_fifo_err),
      .drn_fifo_err_slot(drn_fifo_err_slot),
      .drn_fifo_err_row (drn_fifo_err_row),
      .drn_state_err    (drn_state_err),
      .drn_hol_err      (drn_hol_err),
      .drn_hol_slot     (drn_hol_slot),
      .drn_hol_row      (drn_hol_row),
      .drn_vote_fix     (drn_vote_fix),
      .drn_empty        (drn_empty)
  );

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @* begin
    assume (rst_n == !fv_first);
  end

  // Reference slot queue, filled from the allocation notices
  reg [ERM_SLOTS-1:0] fv_live;
  reg [3:0] fv_rows[0:ERM_SLOTS-1];
  reg [ERM_TAG_W-1:0] fv_tag[0:ERM_SLOTS-1];
  reg [ERM_SLOT_W-1:0] fv_alloc_slot;

  function [ERM_SLOT_W-1:0] fv_slot_inc;
    input [ERM_SLOT_W-1:0] slot;
    begin
      fv_slot_inc = (slot == SLOT_LAST) ? {ERM_SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  // Acceptance pointer, beat counts, instruction counts and outstanding
  // credits
  reg [ERM_SLOT_W-1:0] fv_acc_slot;
  reg [ERM_ROW_W-1:0] fv_acc_row;
  reg [COUNT_W-1:0] fv_acc_count;
  reg [COUNT_W-1:0] fv_out_count;
  reg [COUNT_W-1:0] fv_cred_out;
  reg [COUNT_W-1:0] fv_ins_alloc;
  reg [COUNT_W-1:0] fv_ins_acc;
  reg [COUNT_W-1:0] fv_ins_out;
  reg [ERM_SLOT_W-1:0] fv_ret_slot;
  reg fv_beat_seen;

  wire fv_acc = u_dut.drn_acc_a2;
  wire fv_take = m_r_tvalid & m_r_tready;
  wire fv_hacc_match = chk_hacc_valid & chk_hacc_live & chk_hacc_ok &
      (chk_hacc_slot == drn_exp_slot) & (chk_hacc_row == drn_exp_row);

  wire [3:0] fv_acc_rows = fv_rows[fv_acc_slot];
  wire fv_acc_last = {1'b0, fv_acc_row} == fv_acc_rows - 4'd1;

  wire [COUNT_W-1:0] fv_cred_take = seq_cred_take ? {{(COUNT_W - 4) {1'b0}}, seq_cred_num} :
      {COUNT_W{1'b0}};

  integer slot_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_live <= {ERM_SLOTS{1'b0}};
      fv_alloc_slot <= {ERM_SLOT_W{1'b0}};
      fv_acc_slot <= {ERM_SLOT_W{1'b0}};
      fv_acc_row <= {ERM_ROW_W{1'b0}};
      fv_acc_count <= {COUNT_W{1'b0}};
      fv_out_count <= {COUNT_W{1'b0}};
      fv_cred_out <= {COUNT_W{1'b0}};
      fv_ins_alloc <= {COUNT_W{1'b0}};
      fv_ins_acc <= {COUNT_W{1'b0}};
      fv_ins_out <= {COUNT_W{1'b0}};
      fv_ret_slot <= {ERM_SLOT_W{1'b0}};
      fv_beat_seen <= 1'b0;
      for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin
        fv_rows[slot_idx] <= 4'd1;
        fv_tag[slot_idx]  <= {ERM_TAG_W{1'b0}};
      end
    end else begin
      if (drn_retire_valid) begin
        fv_live[drn_retire_slot] <= 1'b0;
        fv_ins_out <= fv_ins_out + 1'b1;
        fv_ret_slot <= fv_slot_inc(fv_ret_slot);
      end

      if (m_r_tvalid) begin
        fv_beat_seen <= 1'b1;
      end

      if (seq_alloc_valid) begin
        fv_live[fv_alloc_slot] <= 1'b1;
        fv_rows[fv_alloc_slot] <= seq_alloc_rows;
        fv_tag[fv_alloc_slot] <= seq_alloc_tag;
        fv_alloc_slot <= fv_slot_inc(fv_alloc_slot);
        fv_ins_alloc <= fv_ins_alloc + 1'b1;
      end

      if (fv_acc) begin
        fv_acc_count <= fv_acc_count + 1'b1;
        if (fv_acc_last) begin
          fv_ins_acc  <= fv_ins_acc + 1'b1;
          fv_acc_slot <= fv_slot_inc(fv_acc_slot);
          fv_acc_row  <= {ERM_ROW_W{1'b0}};
        end else begin
          fv_acc_row <= fv_acc_row + 1'b1;
        end
      end

      if (fv_take) begin
        fv_out_count <= fv_out_count + 1'b1;
      end

      fv_cred_out <= fv_cred_out + fv_cred_take - {{(COUNT_W - 1) {1'b0}}, fv_acc};
    end
  end

  // Sequencer side: allocation in slot order into a free slot with 1 to 8
  // rows, and credits taken only when the drain has them
  always @* begin
    if (rst_n && seq_alloc_valid) begin
      assume (seq_alloc_slot == fv_alloc_slot);
      assume (fv_ins_alloc - fv_ins_out < ERM_SLOTS);
      assume (seq_alloc_rows != 4'd0 && seq_alloc_rows <= ROWS_MAX);
    end
    if (rst_n && seq_cred_take) begin
      assume (seq_cred_num != 4'd0 && seq_cred_num <= ROWS_MAX);
      assume ({3'b000, seq_cred_num} <= drn_cred_avail);
    end
  end

  // Checker side: the expected row is presented only for an instruction
  // allocated since the last one was accepted, and only when credit for it
  // was taken
  always @* begin
    if (rst_n && fv_hacc_match) begin
      assume (fv_ins_alloc != fv_ins_acc);
      assume (fv_cred_out != {COUNT_W{1'b0}});
    end
  end

  // Watched accepted beat
  reg fv_armed;
  reg fv_watched;
  reg [COUNT_W-1:0] fv_watch_count;
  reg [DATA_W-1:0] fv_watch_data;
  reg fv_watch_poison;
  reg [ERM_SLOT_W-1:0] fv_watch_slot;
  reg [ERM_ROW_W-1:0] fv_watch_row;
  reg [ERM_TAG_W-1:0] fv_watch_tag;
  reg fv_watch_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_armed   <= 1'b1;
      fv_watched <= 1'b0;
    end else begin
      if (fv_armed && fv_watch && fv_acc) begin
        fv_armed <= 1'b0;
        fv_watched <= 1'b1;
        fv_watch_count <= fv_acc_count;
        fv_watch_data <= u_dut.drn_data_a2;
        fv_watch_poison <= u_dut.drn_poison_a2;
        fv_watch_slot <= fv_acc_slot;
        fv_watch_row <= fv_acc_row;
        fv_watch_tag <= fv_tag[fv_acc_slot];
        fv_watch_last <= fv_acc_last;
      end
      if (fv_watched && fv_take && fv_out_count == fv_watch_count) begin
        fv_watched <= 1'b0;
      end
    end
  end

  // Held beats and output handshake history
  wire [COUNT_W-1:0] fv_stored = {{(COUNT_W - 7) {1'b0}}, u_dut.drn_ram_cnt} +
      {{(COUNT_W - 1) {1'b0}}, u_dut.drn_rd_valid} + {{(COUNT_W - 1) {1'b0}}, m_r_tvalid};

  reg fv_past_valid;
  reg fv_past_held;
  reg [DATA_W-1:0] fv_past_data;
  reg [80:0] fv_past_user;
  reg fv_past_last;

  always @(posedge clk) begin
    fv_past_valid <= rst_n;
    fv_past_held  <= m_r_tvalid & ~m_r_tready;
    fv_past_data  <= m_r_tdata[DATA_W-1:0];
    fv_past_user  <= m_r_tuser;
    fv_past_last  <= m_r_tlast;
  end

  wire [ERM_ROW_W-1:0] fv_user_row = m_r_tuser[ERM_RU_ROW_LSB+:ERM_ROW_W];
  wire [ERM_TAG_W-1:0] fv_user_tag = m_r_tuser[ERM_RU_TAG_LSB+:ERM_TAG_W];
  wire fv_user_poison = m_r_tuser[ERM_RU_POISON_BIT];

  // Property groups, each task proves one group to keep the solver fast
  wire fv_on_acc = rst_n && CHECKS[0];
  wire fv_on_count = rst_n && CHECKS[1];
  wire fv_on_watch = rst_n && CHECKS[2];
  wire fv_on_retire = rst_n && CHECKS[3];
  wire fv_on_port = rst_n && CHECKS[4];

  // Acceptance on the expected pointer only
  always @* begin
    if (fv_on_acc) begin
      assert (drn_exp_slot == fv_acc_slot);
      assert (drn_exp_row == fv_acc_row);
      if (fv_acc) begin
        assert (fv_hacc_match);
        assert (fv_live[fv_acc_slot]);
      end
    end
  end

  // Nothing lost, duplicated or over-committed inside the drain
  always @* begin
    if (fv_on_count) begin
      assert (fv_stored == fv_acc_count - fv_out_count);
      assert (fv_stored <= FIFO_ROWS);
      assert ({1'b0, drn_cred_avail} + fv_cred_out + fv_stored == FIFO_ROWS);
    end
  end

  // The watched beat leaves in its own place, as the row and instruction it
  // was accepted for, with its own data or zero data when poisoned
  wire fv_watch_out = fv_on_watch && fv_watched && m_r_tvalid && fv_out_count == fv_watch_count;

  always @* begin
    if (fv_watch_out) begin
      assert (drn_retire_slot == fv_watch_slot);
      assert (fv_user_row == fv_watch_row);
      assert (fv_user_tag == fv_watch_tag);
      assert (m_r_tlast == fv_watch_last);
      if (fv_user_poison) begin
        assert (m_r_tdata[DATA_W-1:0] == {DATA_W{1'b0}});
      end else begin
        assert (m_r_tdata[DATA_W-1:0] == fv_watch_data);
      end
      if (fv_watch_poison) begin
        assert (fv_user_poison);
      end
    end
    if (fv_on_watch && fv_watched) begin
      assert (fv_watch_count - fv_out_count < fv_stored);
    end
  end

  // A slot retires once, in slot order, on its last row, after all its rows
  // were accepted
  always @* begin
    if (fv_on_retire) begin
      assert (drn_retire_valid == (fv_take && m_r_tlast));
      if (drn_retire_valid) begin
        assert (fv_ins_out != fv_ins_acc);
        assert (fv_live[drn_retire_slot]);
        assert (drn_retire_slot == fv_ret_slot);
      end
    end
  end

  // Beat parity over TUSER 15:0 and TLAST, and TUSER and TLAST at zero until
  // the first beat
  always @* begin
    if (fv_on_port && m_r_tvalid) begin
      assert (m_r_tuser[ERM_RU_UPAR_BIT] == ^{m_r_tuser[ERM_RU_META_W-1:0], m_r_tlast});
    end
    if (fv_on_port && !fv_beat_seen && !m_r_tvalid) begin
      assert (m_r_tuser == 81'd0);
      assert (!m_r_tlast);
    end
  end

  // A beat offered on the result port is held until taken
  always @* begin
    if (fv_on_port && fv_past_valid && fv_past_held) begin
      assert (m_r_tvalid);
      assert (m_r_tdata[DATA_W-1:0] == fv_past_data);
      assert (m_r_tuser == fv_past_user);
      assert (m_r_tlast == fv_past_last);
    end
  end

  // The three copies of the control state agree
  always @* begin
    if (fv_on_port) begin
      assert (u_dut.drn_ctl_a_q == u_dut.drn_ctl_b_q);
      assert (u_dut.drn_ctl_a_q == u_dut.drn_ctl_c_q);
    end
  end

  // Full FIFO, bypass, slot wrap and a poisoned watched beat
  always @* begin
    if (rst_n) begin
      cover (fv_stored == FIFO_ROWS);
      cover (u_dut.drn_byp && fv_out_count != {COUNT_W{1'b0}});
      cover (drn_retire_valid && drn_retire_slot == SLOT_LAST);
      cover (fv_take && fv_watched && fv_out_count == fv_watch_count && fv_past_valid &&
             fv_past_held && u_dut.drn_rd_valid);
      cover (fv_take && fv_watched && fv_out_count == fv_watch_count && fv_watch_poison);
    end
  end

endmodule

// B port into the held B stores of all eight stages, in both B layouts
module fv_bt #(
    parameter integer VARIANT = 0,
    parameter integer LANES   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire         port_in_valid,
    input wire [511:0] port_in_data,
    input wire [ 31:0] port_in_user,
    input wire         port_in_last,
    input wire [  7:0] port_in_id,

    input wire       port_fill_valid,
    input wire [3:0] port_fill_slot,
    input wire [7:0] port_fill_tag,
    input wire       port_fill_bt,

    input wire [51:0] bh_sb
);

  `include "erm_dpas_defs.vh"

  localparam integer DP = (VARIANT == ERM_VARIANT_DP) ? 1 : 0;
  localparam integer SCALES = 1 - DP;
  localparam integer LANE_W = (DP != 0) ? 64 : 32;
  localparam integer B_BEATS = (DP != 0) ? ERM_B_BEATS_DP : ERM_B_BEATS_LP;
  localparam integer DATA_W = ERM_B_W + SCALES * ERM_B_USER_W;
  localparam integer PAR_W = DATA_W / 8;
  localparam integer STAGES = ERM_STAGES_MAX;
  localparam integer POS_W = 4;
  localparam [POS_W-1:0] POS_MAX = {POS_W{1'b1}};
  localparam [3:0] BEATS = B_BEATS;
  localparam [2:0] LAST_BEAT = B_BEATS - 1;

  wire              port_in_ready;
  wire              port_write;
  wire [       3:0] port_slot;
  wire [       2:0] port_beat;
  wire              port_bt;
  wire [DATA_W-1:0] port_data;
  wire [ PAR_W-1:0] port_par;
  wire              port_done;
  wire              port_bad;
  wire              port_short;
  wire              port_long;
  wire              port_stray;
  wire              port_vote_err;
  wire [      31:0] port_scale;
  wire [       3:0] port_spar;

  erm_stage_buf_port #(
      .DATA_W (DATA_W),
      .SIDE_W (1),
      .SIDE_EN(1)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_run       (1'b1),
      .port_in_valid  (port_in_valid),
      .port_in_ready  (port_in_ready),
      .port_in_data   (DATA_W'({port_in_user, port_in_data})),
      .port_in_last   (port_in_last),
      .port_in_id     (port_in_id),
      .port_fill_valid(port_fill_valid),
      .port_fill_slot (port_fill_slot),
      .port_fill_tag  (port_fill_tag),
      .port_fill_beats(BEATS),
      .port_fill_side (port_fill_bt),
      .port_write     (port_write),
      .port_slot      (port_slot),
      .port_beat      (port_beat),
      .port_side      (port_bt),
      .port_data      (port_data),
      .port_par       (port_par),
      .port_done      (port_done),
      .port_bad       (port_bad),
      .port_short     (port_short),
      .port_long      (port_long),
      .port_stray     (port_stray),
      .port_vote_err  (port_vote_err)
  );

  generate
    if (SCALES != 0) begin : g_scale
      assign port_scale = port_data[ERM_B_W+:ERM_B_USER_W];
      assign port_spar  = port_par[ERM_B_W/8+:ERM_B_USER_W/8];
    end else begin : g_no_scale
      assign port_scale = 32'd0;
      assign port_spar  = 4'd0;
    end
  endgenerate

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @* begin
    assume (rst_n == !fv_first);
  end

  // Reference framing, as in the port proof
  wire             fv_fire = port_in_valid & port_in_ready;
  reg              fv_open;
  reg              fv_match;
  reg  [POS_W-1:0] fv_pos;
  reg  [      3:0] fv_open_slot;
  reg  [      7:0] fv_open_tag;
  reg              fv_open_bt;

  wire             fv_beat_match = fv_open ? fv_match : port_in_id == port_fill_tag;
  wire [POS_W-1:0] fv_beat_pos = fv_open ? fv_pos : {POS_W{1'b0}};
  wire             fv_beat_keep = fv_beat_match && fv_beat_pos < BEATS;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_open  <= 1'b0;
      fv_match <= 1'b0;
      fv_pos   <= {POS_W{1'b0}};
    end else if (fv_fire) begin
      fv_open  <= !port_in_last;
      fv_match <= fv_beat_match;
      fv_pos   <= (fv_beat_pos == POS_MAX) ? POS_MAX : fv_beat_pos + 1'b1;
      if (!fv_open) begin
        fv_open_slot <= port_fill_slot;
        fv_open_tag  <= port_fill_tag;
        fv_open_bt   <= port_fill_bt;
      end
    end
  end

  // The sequencer holds the B pointer, bt included, while a packet is open.
  // Between packets it may name any slot and layout, so the pointer can
  // change in the cycle after a last beat while that beat is still in the
  // slice.
  always @* begin
    if (port_fill_valid) begin
      assume (port_fill_slot < ERM_SLOTS);
    end
    if (rst_n && fv_open && port_fill_valid) begin
      assume (port_fill_slot == fv_open_slot);
      assume (port_fill_tag == fv_open_tag);
      assume (port_fill_bt == fv_open_bt);
    end
    assume (!bh_sb[ERM_SB_PRE_VALID]);
  end

  // Kept beat of the previous cycle, with the layout of its pointer
  reg               fv_wr;
  reg  [       3:0] fv_wr_slot;
  reg  [       2:0] fv_wr_beat;
  reg               fv_wr_bt;
  reg  [     511:0] fv_wr_data;
  reg  [      31:0] fv_wr_user;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_wr <= 1'b0;
    end else begin
      fv_wr <= fv_fire && fv_beat_keep;
    end
    fv_wr_slot <= port_fill_slot;
    fv_wr_beat <= fv_beat_pos[2:0];
    fv_wr_bt   <= port_fill_bt;
    fv_wr_data <= port_in_data;
    fv_wr_user <= port_in_user;
  end

  // Packet being written, and whether its last beat was written a cycle ago
  reg fv_pkt_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_pkt_end <= 1'b0;
    end else begin
      fv_pkt_end <= fv_wr && fv_wr_beat == LAST_BEAT;
    end
  end

  always @* begin
    if (rst_n) begin
      assert (!port_vote_err);
      assert (port_write == fv_wr);
      if (fv_wr) begin
        assert (port_slot == fv_wr_slot);
        assert (port_beat == fv_wr_beat);
        assert (port_bt == fv_wr_bt);
      end
    end
  end

  genvar stage_idx;
  genvar lane_idx;

  generate
    for (stage_idx = 0; stage_idx < STAGES; stage_idx = stage_idx + 1) begin : g_stage
      localparam integer SM_BEAT = (DP != 0) ? stage_idx / 2 : stage_idx;
      localparam integer GROUP = stage_idx / ERM_SCALE_GROUP_STAGES;

      wire [  LANES*LANE_W-1:0] bank0_data;
      wire [LANES*LANE_W/8-1:0] bank0_par;
      wire [       LANES*8-1:0] bank0_scale;
      wire [         LANES-1:0] bank0_spar;
      wire [               3:0] bank0_tag;
      wire                      bank0_tagpar;
      wire [  LANES*LANE_W-1:0] bank1_data;
      wire [LANES*LANE_W/8-1:0] bank1_par;
      wire [       LANES*8-1:0] bank1_scale;
      wire [         LANES-1:0] bank1_spar;
      wire [               3:0] bank1_tag;
      wire                      bank1_tagpar;

      erm_bhold #(
          .VARIANT(VARIANT),
          .LANES  (LANES),
          .LANE_W (LANE_W),
          .STAGE  (stage_idx)
      ) u_bh (
          .clk            (clk),
          .rst_n          (rst_n),
          .bh_wr_valid    (port_write),
          .bh_wr_slot     (port_slot),
          .bh_wr_beat     (port_beat),
          .bh_wr_bt       (port_bt),
          .bh_wr_data     (port_data[511:0]),
          .bh_wr_par      (port_par[63:0]),
          .bh_wr_scale    (port_scale),
          .bh_wr_spar     (port_spar),
          .bh_sb          (bh_sb),
          .bh_bank0_data  (bank0_data),
          .bh_bank0_par   (bank0_par),
          .bh_bank0_scale (bank0_scale),
          .bh_bank0_spar  (bank0_spar),
          .bh_bank0_tag   (bank0_tag),
          .bh_bank0_tagpar(bank0_tagpar),
          .bh_bank1_data  (bank1_data),
          .bh_bank1_par   (bank1_par),
          .bh_bank1_scale (bank1_scale),
          .bh_bank1_spar  (bank1_spar),
          .bh_bank1_tag   (bank1_tag),
          .bh_bank1_tagpar(bank1_tagpar)
      );

      // Only the slot of the write, and no store entry without a write
      wire [ERM_SLOTS-1:0] fv_slot_hit = u_bh.bh_wr_slot_hit;
      wire fv_any_we = (u_bh.bh_wr_data_we | u_bh.bh_wr_scale_we) != {LANES{1'b0}};

      always @* begin
        if (rst_n) begin
          if (fv_any_we) begin
            assert (fv_wr);
            assert (fv_slot_hit == ({{(ERM_SLOTS - 1) {1'b0}}, 1'b1} << fv_wr_slot));
          end
        end
      end

      for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin : g_lane
        // Interface layouts: lane-major beat j holds lanes 2j and 2j + 1 (DP
        // lane j) of every stage, stage-major beat s holds every lane of
        // stage s (DP stages 2b and 2b + 1 in beat b)
        localparam integer BT_BEAT = (DP != 0) ? lane_idx : lane_idx / 2;
        localparam integer BT_SRC = (DP != 0) ? 64 * stage_idx :
            256 * (lane_idx % 2) + 32 * stage_idx;
        localparam integer SM_SRC = (DP != 0) ? 256 * (stage_idx % 2) + 64 * lane_idx :
            32 * lane_idx;
        localparam integer SC_SRC = 16 * (lane_idx % 2) + 8 * GROUP;

        wire fv_data_we = u_bh.bh_wr_data_we[lane_idx];
        wire fv_scale_we = u_bh.bh_wr_scale_we[lane_idx];
        wire [LANE_W-1:0] fv_lane = u_bh.bh_wr_lanes[lane_idx*LANE_W+:LANE_W];
        wire [LANE_W/8-1:0] fv_lane_par = u_bh.bh_wr_lanes_par[lane_idx*LANE_W/8+:LANE_W/8];
        wire [7:0] fv_lane_scale = u_bh.bh_wr_lanes_scale[lane_idx*8+:8];
        wire fv_lane_spar = u_bh.bh_wr_lanes_spar[lane_idx];

        wire fv_exp_we = fv_wr && (fv_wr_bt ? fv_wr_beat == BT_BEAT : fv_wr_beat == SM_BEAT);
        wire fv_exp_scale_we = (SCALES != 0) && fv_wr && fv_wr_beat == lane_idx / 2;
        wire [LANE_W-1:0] fv_exp_lane = fv_wr_bt ? fv_wr_data[BT_SRC+:LANE_W] :
            fv_wr_data[SM_SRC+:LANE_W];
        wire [7:0] fv_exp_scale = fv_wr_user[SC_SRC+:8];

        reg [LANE_W/8-1:0] fv_exp_par;
        integer byte_idx;

        always @* begin
          for (byte_idx = 0; byte_idx < LANE_W / 8; byte_idx = byte_idx + 1) begin
            fv_exp_par[byte_idx] = ^fv_exp_lane[8*byte_idx+:8];
          end
        end

        // Writes of this lane within the packet of the last write, saturating
        reg [1:0] fv_data_cnt;
        reg [1:0] fv_scale_cnt;

        always @(posedge clk) begin
          if (!rst_n) begin
            fv_data_cnt  <= 2'd0;
            fv_scale_cnt <= 2'd0;
          end else if (fv_wr) begin
            if (fv_wr_beat == 3'd0) begin
              fv_data_cnt  <= {1'b0, fv_data_we};
              fv_scale_cnt <= {1'b0, fv_scale_we};
            end else begin
              fv_data_cnt  <= (fv_data_cnt == 2'd3) ? 2'd3 : fv_data_cnt + {1'b0, fv_data_we};
              fv_scale_cnt <= (fv_scale_cnt == 2'd3) ? 2'd3 : fv_scale_cnt + {1'b0, fv_scale_we};
            end
          end
        end

        always @* begin
          if (rst_n) begin
            assert (fv_data_we == fv_exp_we);
            assert (fv_scale_we == fv_exp_scale_we);
            if (fv_exp_we) begin
              assert (fv_lane == fv_exp_lane);
              assert (fv_lane_par == fv_exp_par);
            end
            if (fv_exp_scale_we) begin
              assert (fv_lane_scale == fv_exp_scale);
              assert (fv_lane_spar == ^fv_exp_scale);
            end

            // After the last beat of a packet, every lane of every stage
            // was written once
            if (fv_pkt_end) begin
              assert (fv_data_cnt == 2'd1);
              assert (fv_scale_cnt == ((SCALES != 0) ? 2'd1 : 2'd0));
            end
          end
        end
      end
    end
  endgenerate

  // A lane-major packet whose last beat is written while the pointer already
  // names a stage-major packet, the reverse, and the two back to back
  reg fv_done_bt;

  always @(posedge clk) begin
    if (!rst_n) fv_done_bt <= 1'b0;
    else if (port_done && !port_bad) fv_done_bt <= port_fill_bt;
  end

  always @* begin
    if (rst_n) begin
      cover (fv_pkt_end && fv_done_bt);
      cover (fv_pkt_end && !fv_done_bt);
      cover (port_write && port_bt && port_beat == LAST_BEAT && port_fill_valid &&
             !port_fill_bt && fv_fire);
      cover (port_write && !port_bt && port_beat == LAST_BEAT && port_fill_valid &&
             port_fill_bt && fv_fire);
    end
  end

endmodule

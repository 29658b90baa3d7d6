// Held B store of one stage and its two B banks. The store keeps this
// stage's slice of B for every slot, written lane by lane from the B port
// beats in either layout, and in LP the B scale of each lane for this stage's
// block. A preload mark at the stage input reads the slot's entry and loads
// it, with the slot number as tag, into the named bank two cycles later.
module erm_bhold #(
    parameter integer VARIANT = 0,
    parameter integer LANES   = 16,
    parameter integer LANE_W  = 32,
    parameter integer STAGE   = 0
) (
    input wire clk,
    input wire rst_n,

    // Held B write
    input wire         bh_wr_valid,
    input wire [  3:0] bh_wr_slot,
    input wire [  2:0] bh_wr_beat,
    input wire         bh_wr_bt,
    input wire [511:0] bh_wr_data,
    input wire [ 63:0] bh_wr_par,
    input wire [ 31:0] bh_wr_scale,
    input wire [  3:0] bh_wr_spar,

    // Stage input sideband, preload fields
    input wire [51:0] bh_sb,

    // Banks
    output wire [  LANES*LANE_W-1:0] bh_bank0_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank0_par,
    output wire [       LANES*8-1:0] bh_bank0_scale,
    output wire [         LANES-1:0] bh_bank0_spar,
    output wire [               3:0] bh_bank0_tag,
    output wire                      bh_bank0_tagpar,
    output wire [  LANES*LANE_W-1:0] bh_bank1_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank1_par,
    output wire [       LANES*8-1:0] bh_bank1_scale,
    output wire [         LANES-1:0] bh_bank1_spar,
    output wire [               3:0] bh_bank1_tag,
    output wire                      bh_bank1_tagpar
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DP = (VARIANT == ERM_VARIANT_DP) ? 1 : 0;
  localparam integer SCALES = 1 - DP;
  localparam integer P_W = LANES * LANE_W;
  localparam integer PP_W = P_W / 8;
  localparam integer LP_W = LANE_W / 8;
  localparam integer SC_W = ERM_SCALE_W;
  localparam integer S_W = LANES * SC_W;

  // Stage-major: the beat of this stage and where its lanes start
  localparam integer BEAT = (DP != 0) ? STAGE / 2 : STAGE;
  localparam integer BEAT_LSB = (DP != 0) ? (ERM_B_W / 2) * (STAGE % 2) : 0;

  // Lane-major: lanes per beat, and where this stage's field starts in a half
  localparam integer BT_LANES = (DP != 0) ? 1 : 2;
  localparam integer BT_HALF_W = ERM_B_W / BT_LANES;
  localparam integer BT_LSB = STAGE * LANE_W;

  // Scale byte of this stage's block in each 16-bit lane field of B TUSER
  localparam integer GROUP = STAGE / ERM_SCALE_GROUP_STAGES;

  localparam integer LO_LANES = LANES - LANES / 2;
  localparam integer HALVES = (LANES > 1) ? 2 : 1;

  // Write decode, one enable and source per lane
  wire [     LANES-1:0] bh_wr_data_we;
  wire [     LANES-1:0] bh_wr_scale_we;
  wire [       P_W-1:0] bh_wr_lanes;
  wire [      PP_W-1:0] bh_wr_lanes_par;
  wire [       S_W-1:0] bh_wr_lanes_scale;
  wire [     LANES-1:0] bh_wr_lanes_spar;
  wire [ ERM_SLOTS-1:0] bh_wr_slot_hit;

  wire                  bh_pre_valid;
  wire [ERM_SLOT_W-1:0] bh_pre_slot;
  wire                  bh_pre_bank;
  wire [       P_W-1:0] bh_rd_data;
  wire [      PP_W-1:0] bh_rd_par;
  // The DP build reads no scales
  // verilator lint_off UNUSEDSIGNAL
  wire [       S_W-1:0] bh_rd_scale;
  wire [     LANES-1:0] bh_rd_spar;
  // verilator lint_on UNUSEDSIGNAL

  // Preload pipeline
  reg                   bh_pre_valid_q;
  reg                   bh_pre_bank_q;
  reg  [ERM_SLOT_W-1:0] bh_pre_tag_q;
  reg                   bh_pre_tagpar_q;
  reg  [       P_W-1:0] bh_rd_data_q;
  reg  [      PP_W-1:0] bh_rd_par_q;

  // Banks
  reg  [       P_W-1:0] bh_bank0_data_q;
  reg  [      PP_W-1:0] bh_bank0_par_q;
  reg  [ERM_SLOT_W-1:0] bh_bank0_tag_q;
  reg                   bh_bank0_tagpar_q;
  reg  [       P_W-1:0] bh_bank1_data_q;
  reg  [      PP_W-1:0] bh_bank1_par_q;
  reg  [ERM_SLOT_W-1:0] bh_bank1_tag_q;
  reg                   bh_bank1_tagpar_q;

  assign bh_pre_valid = bh_sb[ERM_SB_PRE_VALID];
  assign bh_pre_slot  = bh_sb[ERM_SB_PRE_SLOT_LSB+:ERM_SLOT_W];
  assign bh_pre_bank  = bh_sb[ERM_SB_PRE_BANK];

  genvar lane_idx;
  genvar half_idx;
  genvar slot_idx;

  // Lane sources. Lane l takes its dword from the stage's beat without bt, or
  // from beat l / BT_LANES with it, and its scale from beat l / 2 in both.
  generate
    for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin : g_lane
      localparam integer SM_LSB = BEAT_LSB + lane_idx * LANE_W;
      localparam integer BT_BEAT = lane_idx / BT_LANES;
      localparam integer BT_SRC_LSB = (lane_idx % BT_LANES) * BT_HALF_W + BT_LSB;
      localparam integer SC_BEAT = lane_idx / 2;
      localparam integer SC_FIELD = 2 * (lane_idx % 2) + GROUP;

      wire bh_sm_hit = bh_wr_beat == BEAT[ERM_ROW_W-1:0];
      wire bh_bt_hit = bh_wr_beat == BT_BEAT[ERM_ROW_W-1:0];

      assign bh_wr_data_we[lane_idx] = bh_wr_valid & (bh_wr_bt ? bh_bt_hit : bh_sm_hit);
      assign bh_wr_scale_we[lane_idx] = (SCALES != 0) && bh_wr_valid &&
          bh_wr_beat == SC_BEAT[ERM_ROW_W-1:0];

      assign bh_wr_lanes[lane_idx*LANE_W+:LANE_W] = bh_wr_bt ?
          bh_wr_data[BT_SRC_LSB+:LANE_W] : bh_wr_data[SM_LSB+:LANE_W];
      assign bh_wr_lanes_par[lane_idx*LP_W+:LP_W] = bh_wr_bt ?
          bh_wr_par[BT_SRC_LSB/8+:LP_W] : bh_wr_par[SM_LSB/8+:LP_W];
      assign bh_wr_lanes_scale[lane_idx*SC_W+:SC_W] = bh_wr_scale[SC_FIELD*SC_W+:SC_W];
      assign bh_wr_lanes_spar[lane_idx] = bh_wr_spar[SC_FIELD];
    end

    for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin : g_slot_hit
      assign bh_wr_slot_hit[slot_idx] = bh_wr_slot == slot_idx;
    end
  endgenerate

  // Held B store per lane half. An entry is the data, its byte parity, and in
  // LP the scale bytes and their parity, each lane with its own enables.
  generate
    for (half_idx = 0; half_idx < HALVES; half_idx = half_idx + 1) begin : g_half
      localparam integer HALF_LANES = (half_idx == 0) ? LO_LANES : LANES - LO_LANES;
      localparam integer LANE_LSB = (half_idx == 0) ? 0 : LO_LANES;
      localparam integer DATA_LSB = LANE_LSB * LANE_W;
      localparam integer DATA_W = HALF_LANES * LANE_W;
      localparam integer PAR_W = DATA_W / 8;
      localparam integer SCALE_W = SCALES * HALF_LANES * SC_W;
      localparam integer SPAR_W = SCALES * HALF_LANES;
      localparam integer SCALE_LSB = DATA_W + PAR_W;
      localparam integer SPAR_LSB = SCALE_LSB + SCALE_W;
      localparam integer ENTRY_W = DATA_W + PAR_W + SCALE_W + SPAR_W;

      wire [ENTRY_W-1:0] bh_store_sel[0:ERM_SLOTS-1];
      wire [ENTRY_W-1:0] bh_store_or [0:ERM_SLOTS-1];

      for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin : g_slot
        reg     [ENTRY_W-1:0] bh_entry_q;
        integer               lane;

        if (SCALES != 0) begin : g_lp
          always @(posedge clk) begin
            for (lane = 0; lane < HALF_LANES; lane = lane + 1) begin
              if (bh_wr_data_we[LANE_LSB+lane] && bh_wr_slot_hit[slot_idx]) begin
                bh_entry_q[lane*LANE_W+:LANE_W] <= bh_wr_lanes[(LANE_LSB+lane)*LANE_W+:LANE_W];
                bh_entry_q[DATA_W+lane*LP_W+:LP_W] <= bh_wr_lanes_par[(LANE_LSB+lane)*LP_W+:LP_W];
              end
              if (bh_wr_scale_we[LANE_LSB+lane] && bh_wr_slot_hit[slot_idx]) begin
                bh_entry_q[SCALE_LSB+lane*SC_W+:SC_W] <=
                    bh_wr_lanes_scale[(LANE_LSB+lane)*SC_W+:SC_W];
                bh_entry_q[SPAR_LSB+lane] <= bh_wr_lanes_spar[LANE_LSB+lane];
              end
            end
          end
        end else begin : g_dp
          always @(posedge clk) begin
            for (lane = 0; lane < HALF_LANES; lane = lane + 1) begin
              if (bh_wr_data_we[LANE_LSB+lane] && bh_wr_slot_hit[slot_idx]) begin
                bh_entry_q[lane*LANE_W+:LANE_W] <= bh_wr_lanes[(LANE_LSB+lane)*LANE_W+:LANE_W];
                bh_entry_q[DATA_W+lane*LP_W+:LP_W] <= bh_wr_lanes_par[(LANE_LSB+lane)*LP_W+:LP_W];
              end
            end
          end
        end

        // AND-OR read mux, a slot number outside the store reads as zero
        assign bh_store_sel[slot_idx] = {ENTRY_W{bh_pre_slot == slot_idx}} & bh_entry_q;
        if (slot_idx == 0) begin : g_first
          assign bh_store_or[slot_idx] = bh_store_sel[slot_idx];
        end else begin : g_next
          assign bh_store_or[slot_idx] = bh_store_or[slot_idx-1] | bh_store_sel[slot_idx];
        end
      end

      assign bh_rd_data[DATA_LSB+:DATA_W] = bh_store_or[ERM_SLOTS-1][DATA_W-1:0];
      assign bh_rd_par[DATA_LSB/8+:PAR_W] = bh_store_or[ERM_SLOTS-1][DATA_W+:PAR_W];
      if (SCALES != 0) begin : g_rd_scale
        assign bh_rd_scale[LANE_LSB*SC_W+:SCALE_W] = bh_store_or[ERM_SLOTS-1][SCALE_LSB+:SCALE_W];
        assign bh_rd_spar[LANE_LSB+:SPAR_W] = bh_store_or[ERM_SLOTS-1][SPAR_LSB+:SPAR_W];
      end
    end
  endgenerate

  generate
    if (SCALES == 0) begin : g_rd_no_scale
      assign bh_rd_scale = {S_W{1'b0}};
      assign bh_rd_spar  = {LANES{1'b0}};
    end
  endgenerate

  // Preload read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bh_pre_valid_q <= 1'b0;
    end else begin
      bh_pre_valid_q <= bh_pre_valid;
    end
  end

  always @(posedge clk) begin
    if (bh_pre_valid) begin
      bh_pre_bank_q   <= bh_pre_bank;
      bh_pre_tag_q    <= bh_pre_slot;
      bh_pre_tagpar_q <= ^bh_pre_slot;
      bh_rd_data_q    <= bh_rd_data;
      bh_rd_par_q     <= bh_rd_par;
    end
  end

  // Bank write
  always @(posedge clk) begin
    if (bh_pre_valid_q && !bh_pre_bank_q) begin
      bh_bank0_data_q   <= bh_rd_data_q;
      bh_bank0_par_q    <= bh_rd_par_q;
      bh_bank0_tag_q    <= bh_pre_tag_q;
      bh_bank0_tagpar_q <= bh_pre_tagpar_q;
    end
  end

  always @(posedge clk) begin
    if (bh_pre_valid_q && bh_pre_bank_q) begin
      bh_bank1_data_q   <= bh_rd_data_q;
      bh_bank1_par_q    <= bh_rd_par_q;
      bh_bank1_tag_q    <= bh_pre_tag_q;
      bh_bank1_tagpar_q <= bh_pre_tagpar_q;
    end
  end

  assign bh_bank0_data = bh_bank0_data_q;
  assign bh_bank0_par = bh_bank0_par_q;
  assign bh_bank0_tag = bh_bank0_tag_q;
  assign bh_bank0_tagpar = bh_bank0_tagpar_q;
  assign bh_bank1_data = bh_bank1_data_q;
  assign bh_bank1_par = bh_bank1_par_q;
  assign bh_bank1_tag = bh_bank1_tag_q;
  assign bh_bank1_tagpar = bh_bank1_tagpar_q;

  // Scales beside the data, under the same preload and tag (LP)
  generate
    if (SCALES != 0) begin : g_scale
      reg [  S_W-1:0] bh_rd_scale_q;
      reg [LANES-1:0] bh_rd_spar_q;
      reg [  S_W-1:0] bh_bank0_scale_q;
      reg [LANES-1:0] bh_bank0_spar_q;
      reg [  S_W-1:0] bh_bank1_scale_q;
      reg [LANES-1:0] bh_bank1_spar_q;

      always @(posedge clk) begin
        if (bh_pre_valid) begin
          bh_rd_scale_q <= bh_rd_scale;
          bh_rd_spar_q  <= bh_rd_spar;
        end
      end

      always @(posedge clk) begin
        if (bh_pre_valid_q && !bh_pre_bank_q) begin
          bh_bank0_scale_q <= bh_rd_scale_q;
          bh_bank0_spar_q  <= bh_rd_spar_q;
        end
      end

      always @(posedge clk) begin
        if (bh_pre_valid_q && bh_pre_bank_q) begin
          bh_bank1_scale_q <= bh_rd_scale_q;
          bh_bank1_spar_q  <= bh_rd_spar_q;
        end
      end

      assign bh_bank0_scale = bh_bank0_scale_q;
      assign bh_bank0_spar  = bh_bank0_spar_q;
      assign bh_bank1_scale = bh_bank1_scale_q;
      assign bh_bank1_spar  = bh_bank1_spar_q;
    end else begin : g_no_scale
      assign bh_bank0_scale = {S_W{1'b0}};
      assign bh_bank0_spar  = {LANES{1'b0}};
      assign bh_bank1_scale = {S_W{1'b0}};
      assign bh_bank1_spar  = {LANES{1'b0}};
    end
  endgenerate

endmodule

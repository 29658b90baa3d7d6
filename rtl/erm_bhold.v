// Held B store of one stage and its two B banks. The store keeps this
// stage's slice of B for every slot, written from the B port beats. A preload
// mark at the stage input reads the slot's entry and loads it, with the slot
// number as tag, into the named bank two cycles later.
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
    input wire [511:0] bh_wr_data,
    input wire [ 63:0] bh_wr_par,

    // Stage input sideband, preload fields
    input wire [51:0] bh_sb,

    // Banks
    output wire [  LANES*LANE_W-1:0] bh_bank0_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank0_par,
    output wire [               3:0] bh_bank0_tag,
    output wire                      bh_bank0_tagpar,
    output wire [  LANES*LANE_W-1:0] bh_bank1_data,
    output wire [LANES*LANE_W/8-1:0] bh_bank1_par,
    output wire [               3:0] bh_bank1_tag,
    output wire                      bh_bank1_tagpar
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer P_W = LANES * LANE_W;
  localparam integer PP_W = P_W / 8;
  localparam integer BEAT = (VARIANT == ERM_VARIANT_DP) ? STAGE / 2 : STAGE;
  localparam integer BEAT_LSB = (VARIANT == ERM_VARIANT_DP) ? (ERM_B_W / 2) * (STAGE % 2) : 0;
  localparam integer LO_LANES = LANES - LANES / 2;
  localparam integer HALVES = (LANES > 1) ? 2 : 1;

  wire                  bh_wr_hit;
  wire [       P_W-1:0] bh_wr_lanes;
  wire [      PP_W-1:0] bh_wr_lanes_par;

  wire                  bh_pre_valid;
  wire [ERM_SLOT_W-1:0] bh_pre_slot;
  wire                  bh_pre_bank;
  wire [       P_W-1:0] bh_rd_data;
  wire [      PP_W-1:0] bh_rd_par;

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

  // Lanes of this stage
  assign bh_wr_hit = bh_wr_valid & (bh_wr_beat == BEAT[ERM_ROW_W-1:0]);
  assign bh_wr_lanes = bh_wr_data[BEAT_LSB+:P_W];
  assign bh_wr_lanes_par = bh_wr_par[BEAT_LSB/8+:PP_W];

  assign bh_pre_valid = bh_sb[ERM_SB_PRE_VALID];
  assign bh_pre_slot = bh_sb[ERM_SB_PRE_SLOT_LSB+:ERM_SLOT_W];
  assign bh_pre_bank = bh_sb[ERM_SB_PRE_BANK];

  // Held B store per lane half
  genvar half_idx;
  genvar slot_idx;
  generate
    for (half_idx = 0; half_idx < HALVES; half_idx = half_idx + 1) begin : g_half
      localparam integer HALF_LANES = (half_idx == 0) ? LO_LANES : LANES - LO_LANES;
      localparam integer DATA_LSB = (half_idx == 0) ? 0 : LO_LANES * LANE_W;
      localparam integer DATA_W = HALF_LANES * LANE_W;
      localparam integer PAR_W = DATA_W / 8;
      localparam integer ENTRY_W = DATA_W + PAR_W;

      wire [ENTRY_W-1:0] bh_store_sel[0:ERM_SLOTS-1];
      wire [ENTRY_W-1:0] bh_store_or [0:ERM_SLOTS-1];

      for (slot_idx = 0; slot_idx < ERM_SLOTS; slot_idx = slot_idx + 1) begin : g_slot
        reg [ENTRY_W-1:0] bh_entry_q;

        always @(posedge clk) begin
          if (bh_wr_hit && (bh_wr_slot == slot_idx)) begin
            bh_entry_q <= {bh_wr_lanes_par[DATA_LSB/8+:PAR_W], bh_wr_lanes[DATA_LSB+:DATA_W]};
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

endmodule

// Bound checker for erm_bhold

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_bhold_sva #(
    parameter integer VARIANT = 0,
    parameter integer LANES   = 16,
    parameter integer LANE_W  = 32,
    parameter integer STAGE   = 0
) (
    input logic clk,
    input logic rst_n,

    input logic         bh_wr_valid,
    input logic [  3:0] bh_wr_slot,
    input logic [  2:0] bh_wr_beat,
    input logic         bh_wr_bt,
    input logic [511:0] bh_wr_data,
    input logic [ 63:0] bh_wr_par,
    input logic [ 31:0] bh_wr_scale,
    input logic [  3:0] bh_wr_spar,
    input logic [ 51:0] bh_sb,

    input logic [  LANES*LANE_W-1:0] bh_bank0_data,
    input logic [LANES*LANE_W/8-1:0] bh_bank0_par,
    input logic [               3:0] bh_bank0_tag,
    input logic                      bh_bank0_tagpar,
    input logic [       LANES*8-1:0] bh_bank0_scale,
    input logic [         LANES-1:0] bh_bank0_spar,
    input logic [  LANES*LANE_W-1:0] bh_bank1_data,
    input logic [LANES*LANE_W/8-1:0] bh_bank1_par,
    input logic [       LANES*8-1:0] bh_bank1_scale,
    input logic [         LANES-1:0] bh_bank1_spar,
    input logic [               3:0] bh_bank1_tag,
    input logic                      bh_bank1_tagpar,

    // Internal state
    input logic [         LANES-1:0] bh_wr_data_we,
    input logic [         LANES-1:0] bh_wr_scale_we,
    input logic [                 9:0] bh_wr_slot_hit,
    input logic [  LANES*LANE_W-1:0] bh_rd_data,
    input logic [LANES*LANE_W/8-1:0] bh_rd_par,
    input logic [       LANES*8-1:0] bh_rd_scale,
    input logic [         LANES-1:0] bh_rd_spar
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam logic [3:0] SVA_SLOTS = ERM_SLOTS[3:0];
  localparam bit DP = VARIANT == ERM_VARIANT_DP;
  localparam int P_W = LANES * LANE_W;
  localparam int S_W = LANES * 8;
  localparam int GROUP = STAGE / 4;

  wire bh_wr_hit = |(bh_wr_data_we | bh_wr_scale_we);

  logic       sva_pre_valid;
  logic [3:0] sva_pre_slot;
  logic       sva_pre_bank;
  logic       sva_load0;
  logic       sva_load1;

  assign sva_pre_valid = bh_sb[ERM_SB_PRE_VALID];
  assign sva_pre_slot  = bh_sb[ERM_SB_PRE_SLOT_LSB+:4];
  assign sva_pre_bank  = bh_sb[ERM_SB_PRE_BANK];
  assign sva_load0     = sva_pre_valid && !sva_pre_bank;
  assign sva_load1     = sva_pre_valid && sva_pre_bank;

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

  // Inputs
  a_wr_slot :
  assert property (bh_wr_valid |-> bh_wr_slot < SVA_SLOTS);

  a_pre_slot :
  assert property (sva_pre_valid |-> sva_pre_slot < SVA_SLOTS);

  // A preload lands two cycles after its mark
  a_bank0_load :
  assert property (sva_load0 ##2 warm >= 2 |-> bh_bank0_tag == $past(
      sva_pre_slot, 2
  ) && bh_bank0_tagpar == ^$past(
      sva_pre_slot, 2
  ) && bh_bank0_data == $past(
      bh_rd_data, 2
  ) && bh_bank0_par == $past(
      bh_rd_par, 2
  ) && bh_bank0_scale == (DP ? '0 : $past(
      bh_rd_scale, 2
  )) && bh_bank0_spar == (DP ? '0 : $past(
      bh_rd_spar, 2
  )));

  a_bank1_load :
  assert property (sva_load1 ##2 warm >= 2 |-> bh_bank1_tag == $past(
      sva_pre_slot, 2
  ) && bh_bank1_tagpar == ^$past(
      sva_pre_slot, 2
  ) && bh_bank1_data == $past(
      bh_rd_data, 2
  ) && bh_bank1_par == $past(
      bh_rd_par, 2
  ) && bh_bank1_scale == (DP ? '0 : $past(
      bh_rd_scale, 2
  )) && bh_bank1_spar == (DP ? '0 : $past(
      bh_rd_spar, 2
  )));

  // Banks change only by preload
  a_bank0_hold :
  assert property (!sva_load0 ##2 warm >= 2 |-> $stable(
      bh_bank0_data
  ) && $stable(
      bh_bank0_par
  ) && $stable(
      bh_bank0_tag
  ) && $stable(
      bh_bank0_tagpar
  ) && $stable(
      bh_bank0_scale
  ) && $stable(
      bh_bank0_spar
  ));

  a_bank1_hold :
  assert property (!sva_load1 ##2 warm >= 2 |-> $stable(
      bh_bank1_data
  ) && $stable(
      bh_bank1_par
  ) && $stable(
      bh_bank1_tag
  ) && $stable(
      bh_bank1_tagpar
  ) && $stable(
      bh_bank1_scale
  ) && $stable(
      bh_bank1_spar
  ));

  // Lanes of a B write, from the layouts of the interface document. Without
  // bt the beat of this stage writes every lane (DP: beat s / 2). With bt,
  // beat j writes lanes 2j and 2j + 1 (DP: lane j). The scale of lane l
  // comes with beat l / 2 in both layouts.
  logic [LANES-1:0] sva_data_lanes;
  logic [LANES-1:0] sva_scale_lanes;
  logic [  P_W-1:0] sva_wr_lanes;
  logic [P_W/8-1:0] sva_wr_lanes_par;
  logic [  S_W-1:0] sva_wr_scale;
  logic [LANES-1:0] sva_wr_spar;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int src;
      if (!bh_wr_bt) begin
        sva_data_lanes[lane] = DP ? int'(bh_wr_beat) == STAGE / 2 : int'(bh_wr_beat) == STAGE;
        src = DP ? 256 * (STAGE % 2) + 64 * lane : 32 * lane;
      end else begin
        sva_data_lanes[lane] = DP ? int'(bh_wr_beat) == lane : int'(bh_wr_beat) == lane / 2;
        src = DP ? 64 * STAGE : 256 * (lane % 2) + 32 * STAGE;
      end
      sva_data_lanes[lane] = sva_data_lanes[lane] && bh_wr_valid;
      sva_scale_lanes[lane] = !DP && bh_wr_valid && int'(bh_wr_beat) == lane / 2;
      sva_wr_lanes[lane*LANE_W+:LANE_W] = bh_wr_data[src+:LANE_W];
      sva_wr_lanes_par[lane*LANE_W/8+:LANE_W/8] = bh_wr_par[src/8+:LANE_W/8];
      sva_wr_scale[lane*8+:8] = bh_wr_scale[16*(lane%2)+8*GROUP+:8];
      sva_wr_spar[lane] = bh_wr_spar[2*(lane%2)+GROUP];
    end
  end

  a_wr_data_lanes :
  assert property (bh_wr_data_we == sva_data_lanes);

  a_wr_scale_lanes :
  assert property (DP || bh_wr_scale_we == sva_scale_lanes);

  // Write enables
  a_wr_slot_onehot :
  assert property ($onehot0(bh_wr_slot_hit) && (bh_wr_slot < SVA_SLOTS) == (bh_wr_slot_hit != '0));

  a_wr_stage_major_whole :
  assert property (!bh_wr_bt |-> bh_wr_data_we == '0 || &bh_wr_data_we);

  a_wr_bt_pair :
  assert property (bh_wr_bt |-> $countones(bh_wr_data_we) <= (DP ? 1 : 2));

  a_wr_scale_pair :
  assert property ($countones(bh_wr_scale_we) <= (DP ? 0 : 2));

  // Shadow of the store, written by the layouts above. A preload reads, for
  // every lane written since reset, what the shadow holds, so a write to any
  // other lane, slot or beat shows at the next preload of that entry.
  logic [P_W-1:0] shadow_data[ERM_SLOTS];
  logic [P_W/8-1:0] shadow_par[ERM_SLOTS];
  logic [S_W-1:0] shadow_scale[ERM_SLOTS];
  logic [LANES-1:0] shadow_spar[ERM_SLOTS];
  logic [LANES-1:0] shadow_known[ERM_SLOTS];
  logic [LANES-1:0] shadow_scale_known[ERM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ERM_SLOTS; slot++) begin
        shadow_known[slot] <= '0;
        shadow_scale_known[slot] <= '0;
      end
    end else if (bh_wr_valid && bh_wr_slot < SVA_SLOTS) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sva_data_lanes[lane]) begin
          shadow_known[bh_wr_slot][lane] <= 1'b1;
          shadow_data[bh_wr_slot][lane*LANE_W+:LANE_W] <= sva_wr_lanes[lane*LANE_W+:LANE_W];
          shadow_par[bh_wr_slot][lane*LANE_W/8+:LANE_W/8] <=
              sva_wr_lanes_par[lane*LANE_W/8+:LANE_W/8];
        end
        if (sva_scale_lanes[lane]) begin
          shadow_scale_known[bh_wr_slot][lane] <= 1'b1;
          shadow_scale[bh_wr_slot][lane*8+:8] <= sva_wr_scale[lane*8+:8];
          shadow_spar[bh_wr_slot][lane] <= sva_wr_spar[lane];
        end
      end
    end
  end

  logic [  P_W-1:0] sva_known_bits;
  logic [P_W/8-1:0] sva_known_par;
  logic [  S_W-1:0] sva_known_scale;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sva_known_bits[lane*LANE_W+:LANE_W] = {LANE_W{shadow_known[int'(sva_pre_slot) % ERM_SLOTS][lane]}};
      sva_known_par[lane*LANE_W/8+:LANE_W/8] = {
        (LANE_W / 8) {shadow_known[int'(sva_pre_slot) % ERM_SLOTS][lane]}
      };
      sva_known_scale[lane*8+:8] = {8{shadow_scale_known[int'(sva_pre_slot) % ERM_SLOTS][lane]}};
    end
  end

  a_rd_shadow :
  assert property (sva_pre_valid && sva_pre_slot < SVA_SLOTS |->
      ((bh_rd_data ^ shadow_data[sva_pre_slot]) & sva_known_bits) == '0 &&
      ((bh_rd_par ^ shadow_par[sva_pre_slot]) & sva_known_par) == '0 &&
      (DP || ((bh_rd_scale ^ shadow_scale[sva_pre_slot]) & sva_known_scale) == '0) &&
      (DP || ((bh_rd_spar ^ shadow_spar[sva_pre_slot]) &
          shadow_scale_known[sva_pre_slot]) == '0));

  // A preload never reads an entry of this stage in the cycle it is written
  a_pre_unwritten :
  assert property (sva_pre_valid && bh_wr_hit |-> bh_wr_slot != sva_pre_slot);

  // Nor before the last write of the packet that fills it. A lane-major packet
  // writes every stage with every beat, so the pointer must not have let the
  // slot issue while beats 1 to 7 were still to come. A packet that fills the
  // slot again starts at beat 0, which ends the mark of the earlier preload.
  logic [ERM_SLOTS-1:0] sva_preloaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_preloaded <= '0;
    end else begin
      if (bh_wr_valid && bh_wr_beat == 3'd0 && bh_wr_slot < SVA_SLOTS)
        sva_preloaded[bh_wr_slot] <= 1'b0;
      if (sva_pre_valid && sva_pre_slot < SVA_SLOTS) sva_preloaded[sva_pre_slot] <= 1'b1;
    end
  end

  a_pre_after_last_write :
  assert property (bh_wr_hit && bh_wr_beat != 3'd0 && bh_wr_slot < SVA_SLOTS |->
      !sva_preloaded[bh_wr_slot]);

  logic [ERM_SLOTS-1:0] sva_last_bt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_last_bt <= '0;
    else if (bh_wr_valid && bh_wr_slot < SVA_SLOTS) sva_last_bt[bh_wr_slot] <= bh_wr_bt;
  end

  c_pre_bt_entry :
  cover property (sva_pre_valid && sva_pre_slot < SVA_SLOTS && sva_last_bt[sva_pre_slot]);

  c_load0 :
  cover property (sva_load0);

  c_load1 :
  cover property (sva_load1);

  c_load_back_to_back :
  cover property (sva_load0 ##1 sva_load1 && warm >= 1);

  c_load_same_bank :
  cover property (sva_load1 ##1 sva_load1 && warm >= 1);

  c_load_during_write :
  cover property (sva_pre_valid && bh_wr_hit);

  c_write_bt :
  cover property (bh_wr_valid && bh_wr_bt && bh_wr_data_we != '0);

  c_write_bt_after_stage_major :
  cover property (bh_wr_valid && !bh_wr_bt ##1 bh_wr_valid && bh_wr_bt && warm >= 1);

  c_write_stage_major_after_bt :
  cover property (bh_wr_valid && bh_wr_bt ##1 bh_wr_valid && !bh_wr_bt && warm >= 1);

endmodule

bind erm_bhold erm_bhold_sva #(
    .VARIANT(VARIANT),
    .LANES  (LANES),
    .LANE_W (LANE_W),
    .STAGE  (STAGE)
) u_erm_bhold_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .bh_wr_valid    (bh_wr_valid),
    .bh_wr_slot     (bh_wr_slot),
    .bh_wr_beat     (bh_wr_beat),
    .bh_wr_bt       (bh_wr_bt),
    .bh_wr_data     (bh_wr_data),
    .bh_wr_par      (bh_wr_par),
    .bh_wr_scale    (bh_wr_scale),
    .bh_wr_spar     (bh_wr_spar),
    .bh_sb          (bh_sb),
    .bh_bank0_data  (bh_bank0_data),
    .bh_bank0_par   (bh_bank0_par),
    .bh_bank0_tag   (bh_bank0_tag),
    .bh_bank0_tagpar(bh_bank0_tagpar),
    .bh_bank0_scale (bh_bank0_scale),
    .bh_bank0_spar  (bh_bank0_spar),
    .bh_bank1_data  (bh_bank1_data),
    .bh_bank1_par   (bh_bank1_par),
    .bh_bank1_scale (bh_bank1_scale),
    .bh_bank1_spar  (bh_bank1_spar),
    .bh_bank1_tag   (bh_bank1_tag),
    .bh_bank1_tagpar(bh_bank1_tagpar),
    .bh_wr_data_we  (bh_wr_data_we),
    .bh_wr_scale_we (bh_wr_scale_we),
    .bh_wr_slot_hit (bh_wr_slot_hit),
    .bh_rd_data     (bh_rd_data),
    .bh_rd_par      (bh_rd_par),
    .bh_rd_scale    (bh_rd_scale),
    .bh_rd_spar     (bh_rd_spar)
);

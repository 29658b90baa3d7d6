// Bound checker for erm_bhold

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_bhold_sva #(
    parameter integer LANES  = 16,
    parameter integer LANE_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic        bh_wr_valid,
    input logic [ 3:0] bh_wr_slot,
    input logic [51:0] bh_sb,

    input logic [  LANES*LANE_W-1:0] bh_bank0_data,
    input logic [LANES*LANE_W/8-1:0] bh_bank0_par,
    input logic [               3:0] bh_bank0_tag,
    input logic                      bh_bank0_tagpar,
    input logic [  LANES*LANE_W-1:0] bh_bank1_data,
    input logic [LANES*LANE_W/8-1:0] bh_bank1_par,
    input logic [               3:0] bh_bank1_tag,
    input logic                      bh_bank1_tagpar,

    // Internal state
    input logic                      bh_wr_hit,
    input logic [  LANES*LANE_W-1:0] bh_rd_data,
    input logic [LANES*LANE_W/8-1:0] bh_rd_par
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam logic [3:0] SVA_SLOTS = ERM_SLOTS[3:0];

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

  // Inputs
  a_wr_slot :
  assert property (bh_wr_valid |-> bh_wr_slot < SVA_SLOTS);

  a_pre_slot :
  assert property (sva_pre_valid |-> sva_pre_slot < SVA_SLOTS);

  // A preload lands two cycles after its mark
  a_bank0_load :
  assert property (sva_load0 |-> ##2 bh_bank0_tag == $past(
      sva_pre_slot, 2
  ) && bh_bank0_tagpar == ^$past(
      sva_pre_slot, 2
  ) && bh_bank0_data == $past(
      bh_rd_data, 2
  ) && bh_bank0_par == $past(
      bh_rd_par, 2
  ));

  a_bank1_load :
  assert property (sva_load1 |-> ##2 bh_bank1_tag == $past(
      sva_pre_slot, 2
  ) && bh_bank1_tagpar == ^$past(
      sva_pre_slot, 2
  ) && bh_bank1_data == $past(
      bh_rd_data, 2
  ) && bh_bank1_par == $past(
      bh_rd_par, 2
  ));

  // Banks change only by preload
  a_bank0_hold :
  assert property (!sva_load0 |-> ##2 $stable(
      bh_bank0_data
  ) && $stable(
      bh_bank0_par
  ) && $stable(
      bh_bank0_tag
  ) && $stable(
      bh_bank0_tagpar
  ));

  a_bank1_hold :
  assert property (!sva_load1 |-> ##2 $stable(
      bh_bank1_data
  ) && $stable(
      bh_bank1_par
  ) && $stable(
      bh_bank1_tag
  ) && $stable(
      bh_bank1_tagpar
  ));

  c_load0 :
  cover property (sva_load0);

  c_load1 :
  cover property (sva_load1);

  c_load_back_to_back :
  cover property (sva_load0 ##1 sva_load1);

  c_load_same_bank :
  cover property (sva_load1 ##1 sva_load1);

  c_load_during_write :
  cover property (sva_pre_valid && bh_wr_hit);

endmodule

bind erm_bhold erm_bhold_sva #(
    .LANES (LANES),
    .LANE_W(LANE_W)
) u_erm_bhold_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .bh_wr_valid    (bh_wr_valid),
    .bh_wr_slot     (bh_wr_slot),
    .bh_sb          (bh_sb),
    .bh_bank0_data  (bh_bank0_data),
    .bh_bank0_par   (bh_bank0_par),
    .bh_bank0_tag   (bh_bank0_tag),
    .bh_bank0_tagpar(bh_bank0_tagpar),
    .bh_bank1_data  (bh_bank1_data),
    .bh_bank1_par   (bh_bank1_par),
    .bh_bank1_tag   (bh_bank1_tag),
    .bh_bank1_tagpar(bh_bank1_tagpar),
    .bh_wr_hit      (|(bh_wr_data_we | bh_wr_scale_we)),
    .bh_rd_data     (bh_rd_data),
    .bh_rd_par      (bh_rd_par)
);

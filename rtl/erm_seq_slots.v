// Slot records of the sequencer and the operand fill pointers built on them.
// Every record is kept in three copies that are voted bit by bit, and all three
// load the next value computed from the vote. The fill pointer of a port is the
// oldest slot in use that still lacks the operand.
module erm_seq_slots #(
    // Modes in sideband order, plus sr, seed and mx in the LP build (8 in DP)
    parameter integer MODE_W = 26
) (
    input wire clk,
    input wire rst_n,

    // Slot queue
    input wire       slt_alloc,
    input wire [3:0] slt_tail,
    input wire [3:0] slt_head,
    input wire [9:0] slt_use,

    // Decoded queue head
    input wire [MODE_W-1:0] slt_new_mode,
    input wire [       2:0] slt_new_rep,
    input wire              slt_new_czero,
    input wire              slt_new_bt,
    input wire [       7:0] slt_new_tag,
    input wire              slt_new_poison,

    // Operand packets taken or bad
    input wire       slt_a_done,
    input wire       slt_a_bad,
    input wire [3:0] slt_a_slot,
    input wire       slt_b_done,
    input wire       slt_b_bad,
    input wire [3:0] slt_b_slot,
    input wire       slt_c_done,
    input wire       slt_c_bad,
    input wire [3:0] slt_c_slot,

    // Poison and credit marks
    input wire       slt_poison_set,
    input wire [3:0] slt_poison_slot,
    input wire       slt_cred_set,
    input wire [3:0] slt_cred_slot,

    // Record fields of every slot
    output wire [         79:0] slt_tags,
    output wire [10*MODE_W-1:0] slt_modes,
    output wire [         29:0] slt_reps,
    output wire [          9:0] slt_czero,
    output wire [          9:0] slt_bt,
    output wire [          9:0] slt_poison,
    output wire [          9:0] slt_ready,
    output wire [          9:0] slt_cred,

    // Next fill pointers, {found, slot}
    output wire [4:0] slt_a_pick,
    output wire [7:0] slt_a_tag,
    output wire [3:0] slt_a_beats,
    output wire [4:0] slt_b_pick,
    output wire [7:0] slt_b_tag,
    output wire [4:0] slt_c_pick,
    output wire [7:0] slt_c_tag,
    output wire [3:0] slt_c_beats,

    // Copies disagree in this cycle
    output wire slt_vote_err
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NSLOT = ERM_SLOTS;
  localparam integer SW = ERM_SLOT_W;

  // Record fields, modes lowest
  localparam integer REC_MODE_LSB = 0;
  localparam integer REC_MODE_W = MODE_W;
  localparam integer REC_REP_LSB = REC_MODE_LSB + REC_MODE_W;
  localparam integer REC_CZERO = REC_REP_LSB + ERM_ROW_W;
  localparam integer REC_TAG_LSB = REC_CZERO + 1;
  localparam integer REC_POISON = REC_TAG_LSB + ERM_TAG_W;
  localparam integer REC_ADONE = REC_POISON + 1;
  localparam integer REC_BDONE = REC_ADONE + 1;
  localparam integer REC_CDONE = REC_BDONE + 1;
  localparam integer REC_CRED = REC_CDONE + 1;
  localparam integer REC_BT = REC_CRED + 1;
  localparam integer REC_W = REC_BT + 1;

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

  // Three copies and their vote
  reg [NSLOT*REC_W-1:0] slt_rec_a_q;
  reg [NSLOT*REC_W-1:0] slt_rec_b_q;
  reg [NSLOT*REC_W-1:0] slt_rec_c_q;

  wire [NSLOT*REC_W-1:0] slt_rec_q = (slt_rec_a_q & slt_rec_b_q) | (slt_rec_a_q & slt_rec_c_q) | (slt_rec_b_q & slt_rec_c_q);
  wire [NSLOT*REC_W-1:0] slt_rec_d;

  assign slt_vote_err = |((slt_rec_a_q ^ slt_rec_b_q) | (slt_rec_a_q ^ slt_rec_c_q));

  // New record
  wire [REC_W-1:0] slt_rec_new;
  assign slt_rec_new[REC_MODE_LSB+:REC_MODE_W] = slt_new_mode;
  assign slt_rec_new[REC_REP_LSB+:ERM_ROW_W] = slt_new_rep;
  assign slt_rec_new[REC_CZERO] = slt_new_czero;
  assign slt_rec_new[REC_TAG_LSB+:ERM_TAG_W] = slt_new_tag;
  assign slt_rec_new[REC_POISON] = slt_new_poison;
  assign slt_rec_new[REC_ADONE] = 1'b0;
  assign slt_rec_new[REC_BDONE] = 1'b0;
  assign slt_rec_new[REC_CDONE] = slt_new_czero;
  assign slt_rec_new[REC_CRED] = 1'b0;
  assign slt_rec_new[REC_BT] = slt_new_bt;

  wire [ERM_TAG_W-1:0] slt_rec_tag[0:NSLOT-1];
  wire [ERM_ROW_W-1:0] slt_rec_rep[0:NSLOT-1];
  wire [NSLOT-1:0] slt_need_a;
  wire [NSLOT-1:0] slt_need_b;
  wire [NSLOT-1:0] slt_need_c;

  genvar gs;
  generate
    for (gs = 0; gs < NSLOT; gs = gs + 1) begin : g_slot
      wire [REC_W-1:0] slt_rec = slt_rec_q[gs*REC_W+:REC_W];
      wire [REC_W-1:0] slt_rec_set;
      wire slt_alloc_here = slt_alloc && (slt_tail == gs);
      wire slt_a_here = slt_a_slot == gs;
      wire slt_b_here = slt_b_slot == gs;
      wire slt_c_here = slt_c_slot == gs;

      assign slt_rec_set[REC_CZERO:0] = {(REC_CZERO + 1) {1'b0}};
      assign slt_rec_set[REC_TAG_LSB+:ERM_TAG_W] = {ERM_TAG_W{1'b0}};
      assign slt_rec_set[REC_POISON] = (slt_a_bad && slt_a_here) || (slt_b_bad && slt_b_here) ||
          (slt_c_bad && slt_c_here) || (slt_poison_set && slt_poison_slot == gs);
      assign slt_rec_set[REC_ADONE] = slt_a_done && slt_a_here;
      assign slt_rec_set[REC_BDONE] = slt_b_done && slt_b_here;
      assign slt_rec_set[REC_CDONE] = slt_c_done && slt_c_here;
      assign slt_rec_set[REC_CRED] = slt_cred_set && slt_cred_slot == gs;
      assign slt_rec_set[REC_BT] = 1'b0;

      assign slt_rec_d[gs*REC_W+:REC_W] = slt_alloc_here ? slt_rec_new : (slt_rec | slt_rec_set);

      assign slt_rec_tag[gs] = slt_rec[REC_TAG_LSB+:ERM_TAG_W];
      assign slt_rec_rep[gs] = slt_rec[REC_REP_LSB+:ERM_ROW_W];

      assign slt_tags[gs*ERM_TAG_W+:ERM_TAG_W] = slt_rec[REC_TAG_LSB+:ERM_TAG_W];
      assign slt_modes[gs*REC_MODE_W+:REC_MODE_W] = slt_rec[REC_MODE_LSB+:REC_MODE_W];
      assign slt_reps[gs*ERM_ROW_W+:ERM_ROW_W] = slt_rec[REC_REP_LSB+:ERM_ROW_W];
      assign slt_czero[gs] = slt_rec[REC_CZERO];
      assign slt_poison[gs] = slt_rec[REC_POISON];
      assign slt_cred[gs] = slt_rec[REC_CRED];
      assign slt_bt[gs] = slt_rec[REC_BT];
      assign slt_ready[gs] = slt_use[gs] && slt_rec[REC_ADONE] && slt_rec[REC_BDONE] && slt_rec[REC_CDONE];

      // A slot whose packet ends in this cycle is no longer a candidate, so
      // the pointer moves on at the same edge as the done bit is set
      assign slt_need_a[gs] = slt_use[gs] && !slt_rec[REC_ADONE] && !(slt_a_done && slt_a_here);
      assign slt_need_b[gs] = slt_use[gs] && !slt_rec[REC_BDONE] && !(slt_b_done && slt_b_here);
      assign slt_need_c[gs] = slt_use[gs] && !slt_rec[REC_CDONE] && !(slt_c_done && slt_c_here);
    end
  endgenerate

  // Record copies
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slt_rec_a_q <= {(NSLOT * REC_W) {1'b0}};
      slt_rec_b_q <= {(NSLOT * REC_W) {1'b0}};
      slt_rec_c_q <= {(NSLOT * REC_W) {1'b0}};
    end else begin
      slt_rec_a_q <= slt_rec_d;
      slt_rec_b_q <= slt_rec_d;
      slt_rec_c_q <= slt_rec_d;
    end
  end

  // Fill pointers
  assign slt_a_pick  = pick_oldest(slt_need_a, slt_head);
  assign slt_b_pick  = pick_oldest(slt_need_b, slt_head);
  assign slt_c_pick  = pick_oldest(slt_need_c, slt_head);
  assign slt_a_tag   = slt_rec_tag[slt_a_pick[SW-1:0]];
  assign slt_b_tag   = slt_rec_tag[slt_b_pick[SW-1:0]];
  assign slt_c_tag   = slt_rec_tag[slt_c_pick[SW-1:0]];
  assign slt_a_beats = {1'b0, slt_rec_rep[slt_a_pick[SW-1:0]]} + 4'd1;
  assign slt_c_beats = {1'b0, slt_rec_rep[slt_c_pick[SW-1:0]]} + 4'd1;

endmodule

// Packet framing of one operand port against its fill pointer. The first beat
// of a packet is matched with the slot tag, and the beats of a matching packet
// are counted against the beat count of the operand. A packet ends on its
// TLAST beat with a done pulse in that same cycle.
module erm_stage_buf_frame (
    input wire clk,
    input wire rst_n,

    // Beat taken by the port
    input wire       frm_in_fire,
    input wire [7:0] frm_in_tid,
    input wire       frm_in_last,

    // Fill pointer
    input wire [7:0] frm_fill_tag,
    input wire [3:0] frm_fill_beats,

    // Beat disposal
    output wire       frm_write,
    output wire [2:0] frm_beat,

    // Packet end and protocol events
    output wire frm_done,
    output wire frm_bad,
    output wire frm_short,
    output wire frm_long,
    output wire frm_stray,

    output wire frm_vote_err
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] FRM_HEAD = 2'd0;
  localparam [1:0] FRM_BODY = 2'd1;
  localparam [1:0] FRM_DROP_STRAY = 2'd2;
  localparam [1:0] FRM_DROP_LONG = 2'd3;

  localparam integer FRM_STATE_W = 2;
  localparam integer FRM_COUNT_W = 4;
  localparam integer FRM_W = FRM_STATE_W + FRM_COUNT_W;

  wire [      FRM_W-1:0] frm_q;
  wire [FRM_STATE_W-1:0] frm_state;
  wire [FRM_COUNT_W-1:0] frm_count;
  reg  [FRM_STATE_W-1:0] frm_state_d;
  reg  [FRM_COUNT_W-1:0] frm_count_d;

  wire                   frm_at_head;
  wire                   frm_tag_match;
  wire                   frm_in_frame;
  wire [FRM_COUNT_W-1:0] frm_count_next;
  wire                   frm_count_full;

  assign frm_state      = frm_q[FRM_COUNT_W+:FRM_STATE_W];
  assign frm_count      = frm_q[FRM_COUNT_W-1:0];

  // Decode of the beat
  assign frm_at_head    = frm_state == FRM_HEAD;
  assign frm_tag_match  = frm_in_tid == frm_fill_tag;
  assign frm_in_frame   = (frm_at_head & frm_tag_match) | (frm_state == FRM_BODY);
  assign frm_count_next = frm_count + 4'd1;
  assign frm_count_full = frm_count_next == frm_fill_beats;

  assign frm_write      = frm_in_fire & frm_in_frame;
  assign frm_beat       = frm_count[ERM_ROW_W-1:0];

  // Packet end and protocol events
  assign frm_short      = frm_write & frm_in_last & ~frm_count_full;
  assign frm_long       = frm_in_fire & frm_in_last & (frm_state == FRM_DROP_LONG);
  assign frm_stray      = frm_in_fire & frm_at_head & ~frm_tag_match;
  assign frm_done       = (frm_write & frm_in_last) | frm_long;
  assign frm_bad        = frm_short | frm_long;

  // Next framing state
  always @* begin
    frm_state_d = frm_state;
    frm_count_d = frm_count;
    if (frm_in_fire) begin
      if (frm_in_last) begin
        frm_state_d = FRM_HEAD;
        frm_count_d = 4'd0;
      end else if (frm_stray) begin
        frm_state_d = FRM_DROP_STRAY;
      end else if (frm_in_frame) begin
        if (frm_count_full) begin
          frm_state_d = FRM_DROP_LONG;
          frm_count_d = 4'd0;
        end else begin
          frm_state_d = FRM_BODY;
          frm_count_d = frm_count_next;
        end
      end
    end
  end

  erm_stage_buf_vote #(
      .WIDTH(FRM_W)
  ) u_vote (
      .clk     (clk),
      .rst_n   (rst_n),
      .vote_d  ({frm_state_d, frm_count_d}),
      .vote_q  (frm_q),
      .vote_err(frm_vote_err)
  );

endmodule

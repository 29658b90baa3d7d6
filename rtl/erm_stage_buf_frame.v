// Packet framing of one operand port against its fill pointer. The first
// beat of a packet is matched with the slot's tag, and the beats of a matching
// packet are counted off against the operand's beat count. A packet ends on
// its TLAST beat with a done pulse in the same cycle, so the sequencer can
// move the pointer in time for the next beat.
module erm_stage_buf_frame (
    input wire clk,
    input wire rst_n,

    // Head of the skid buffer
    input  wire       frm_head_valid,
    input  wire [7:0] frm_head_tid,
    input  wire       frm_head_last,
    output wire       frm_pop,

    // Fill pointer
    input wire       frm_fill_valid,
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
    output wire frm_stray
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] FRM_HEAD = 2'd0;
  localparam [1:0] FRM_BODY = 2'd1;
  localparam [1:0] FRM_DROP_STRAY = 2'd2;
  localparam [1:0] FRM_DROP_LONG = 2'd3;

  reg  [1:0] frm_state_q;
  reg  [3:0] frm_count_q;

  wire       frm_at_head;
  wire       frm_tag_match;
  wire       frm_in_frame;
  wire [3:0] frm_count_next;
  wire       frm_count_full;

  // Decode of the head beat
  assign frm_pop        = frm_head_valid & frm_fill_valid;
  assign frm_at_head    = frm_state_q == FRM_HEAD;
  assign frm_tag_match  = frm_head_tid == frm_fill_tag;
  assign frm_in_frame   = (frm_at_head & frm_tag_match) | (frm_state_q == FRM_BODY);
  assign frm_count_next = frm_count_q + 4'd1;
  assign frm_count_full = frm_count_next == frm_fill_beats;

  assign frm_write      = frm_pop & frm_in_frame;
  assign frm_beat       = frm_count_q[ERM_ROW_W-1:0];

  // Packet end
  assign frm_short      = frm_write & frm_head_last & ~frm_count_full;
  assign frm_long       = frm_pop & frm_head_last & (frm_state_q == FRM_DROP_LONG);
  assign frm_stray      = frm_pop & frm_at_head & ~frm_tag_match;
  assign frm_done       = (frm_write & frm_head_last) | frm_long;
  assign frm_bad        = frm_short | frm_long;

  // Framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state_q <= FRM_HEAD;
      frm_count_q <= 4'd0;
    end else if (frm_pop) begin
      if (frm_head_last) begin
        frm_state_q <= FRM_HEAD;
        frm_count_q <= 4'd0;
      end else if (frm_stray) begin
        frm_state_q <= FRM_DROP_STRAY;
      end else if (frm_in_frame) begin
        if (frm_count_full) begin
          frm_state_q <= FRM_DROP_LONG;
          frm_count_q <= 4'd0;
        end else begin
          frm_state_q <= FRM_BODY;
          frm_count_q <= frm_count_next;
        end
      end
    end
  end

endmodule

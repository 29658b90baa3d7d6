// Operand port with input byte parity, packet framing and a register slice.
// SIDE_W bits of the fill pointer (the B layout) are kept in the slice's voted
// address beside the slot and beat when SIDE_EN is set.
module erm_stage_buf_port #(
    parameter integer DATA_W  = 512,
    parameter integer SIDE_W  = 1,
    parameter integer SIDE_EN = 0
) (
    input wire clk,
    input wire rst_n,
    input wire port_run,

    // AXI-Stream slave
    input  wire              port_in_valid,
    output wire              port_in_ready,
    input  wire [DATA_W-1:0] port_in_data,
    input  wire              port_in_last,
    input  wire [       7:0] port_in_id,

    // Fill pointer
    input wire              port_fill_valid,
    input wire [       3:0] port_fill_slot,
    input wire [       7:0] port_fill_tag,
    input wire [       3:0] port_fill_beats,
    // verilator lint_off UNUSEDSIGNAL
    input wire [SIDE_W-1:0] port_fill_side,
    // verilator lint_on UNUSEDSIGNAL

    // Beat to store, one cycle after it was taken
    output wire                port_write,
    output wire [         3:0] port_slot,
    output wire [         2:0] port_beat,
    output wire [  SIDE_W-1:0] port_side,
    output wire [  DATA_W-1:0] port_data,
    output wire [DATA_W/8-1:0] port_par,

    // Packet end and protocol events, in the cycle the beat is taken
    output wire port_done,
    output wire port_bad,
    output wire port_short,
    output wire port_long,
    output wire port_stray,

    output wire port_vote_err
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAR_W = DATA_W / 8;
  localparam integer SLICE_W = DATA_W + PAR_W;
  localparam integer ADDR_W = ERM_HOLD_AW + ((SIDE_EN != 0) ? SIDE_W : 0);

  wire                 port_fire;
  wire [    PAR_W-1:0] port_in_par;
  wire                 port_frm_write;
  wire [ERM_ROW_W-1:0] port_frm_beat;
  wire                 port_frm_err;
  wire [  SLICE_W-1:0] port_slice_data;
  wire [   ADDR_W-1:0] port_skid_addr;
  wire [   ADDR_W-1:0] port_slice_addr;
  wire                 port_slice_err;

  // Out of reset, TREADY follows the fill pointer valid alone. The done pulse
  // of a last beat comes in the cycle the beat is taken, so the pointer has
  // moved before the next beat and no beat is taken for a slot that does not
  // need it.
  assign port_in_ready = port_run & port_fill_valid;
  assign port_fire     = port_in_valid & port_in_ready;

  // Byte parity
  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_par
      assign port_in_par[byte_idx] = ^port_in_data[8*byte_idx+:8];
    end
  endgenerate

  erm_stage_buf_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .frm_in_fire   (port_fire),
      .frm_in_tid    (port_in_id),
      .frm_in_last   (port_in_last),
      .frm_fill_tag  (port_fill_tag),
      .frm_fill_beats(port_fill_beats),
      .frm_write     (port_frm_write),
      .frm_beat      (port_frm_beat),
      .frm_done      (port_done),
      .frm_bad       (port_bad),
      .frm_short     (port_short),
      .frm_long      (port_long),
      .frm_stray     (port_stray),
      .frm_vote_err  (port_frm_err)
  );

  // Slice address: side bits, slot, beat
  generate
    if (SIDE_EN != 0) begin : g_side
      assign port_skid_addr = {port_fill_side, port_fill_slot, port_frm_beat};
      assign port_side = port_slice_addr[ERM_HOLD_AW+:SIDE_W];
    end else begin : g_no_side
      assign port_skid_addr = {port_fill_slot, port_frm_beat};
      assign port_side = {SIDE_W{1'b0}};
    end
  endgenerate

  erm_skid #(
      .WIDTH (SLICE_W),
      .ADDR_W(ADDR_W)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_load  (port_fire),
      .skid_in_write (port_frm_write),
      .skid_in_addr  (port_skid_addr),
      .skid_in_data  ({port_in_par, port_in_data}),
      .skid_out_write(port_write),
      .skid_out_addr (port_slice_addr),
      .skid_out_data (port_slice_data),
      .skid_vote_err (port_slice_err)
  );

  assign port_slot     = port_slice_addr[ERM_ROW_W+:ERM_SLOT_W];
  assign port_beat     = port_slice_addr[ERM_ROW_W-1:0];
  assign port_data     = port_slice_data[DATA_W-1:0];
  assign port_par      = port_slice_data[DATA_W+:PAR_W];
  assign port_vote_err = port_frm_err | port_slice_err;

endmodule

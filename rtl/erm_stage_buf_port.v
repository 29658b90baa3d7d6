// One operand port: byte parity at the input, a one-entry register slice and
// the packet framing. TREADY is the fill pointer's valid, and the framing pops
// the head in every cycle that pointer is valid, so the slice is always empty
// or being emptied when a beat is taken. A second, skid entry would never
// fill, and the port still moves a beat per cycle.
module erm_stage_buf_port #(
    parameter integer DATA_W = 512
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
    input wire       port_fill_valid,
    input wire [7:0] port_fill_tag,
    input wire [3:0] port_fill_beats,

    // Beat to store, parity generated at the input
    output wire                port_write,
    output wire [         2:0] port_beat,
    output wire [  DATA_W-1:0] port_data,
    output wire [DATA_W/8-1:0] port_par,

    // Packet end and protocol events
    output wire port_done,
    output wire port_bad,
    output wire port_short,
    output wire port_long,
    output wire port_stray
);

  localparam integer PAR_W = DATA_W / 8;
  localparam integer PAR_LSB = DATA_W;
  localparam integer LAST_BIT = DATA_W + PAR_W;
  localparam integer ID_LSB = LAST_BIT + 1;
  localparam integer SKID_W = ID_LSB + 8;

  wire              port_gate;
  wire              port_skid_valid;
  wire [SKID_W-1:0] port_skid_data;
  wire              port_skid_ready;
  wire [ PAR_W-1:0] port_in_par;
  wire [SKID_W-1:0] port_head;
  wire              port_head_valid;
  wire              port_pop;

  assign port_gate       = port_run & port_fill_valid;
  assign port_in_ready   = port_gate & port_skid_ready;
  assign port_skid_valid = port_in_valid & port_gate;

  // Byte parity
  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin : g_par
      assign port_in_par[byte_idx] = ^port_in_data[8*byte_idx+:8];
    end
  endgenerate

  assign port_skid_data = {port_in_id, port_in_last, port_in_par, port_in_data};

  erm_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (port_skid_valid),
      .skid_in_ready (port_skid_ready),
      .skid_in_data  (port_skid_data),
      .skid_out_valid(port_head_valid),
      .skid_out_ready(port_pop),
      .skid_out_data (port_head)
  );

  erm_stage_buf_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .frm_head_valid(port_head_valid),
      .frm_head_tid  (port_head[ID_LSB+:8]),
      .frm_head_last (port_head[LAST_BIT]),
      .frm_pop       (port_pop),
      .frm_fill_valid(port_fill_valid),
      .frm_fill_tag  (port_fill_tag),
      .frm_fill_beats(port_fill_beats),
      .frm_write     (port_write),
      .frm_beat      (port_beat),
      .frm_done      (port_done),
      .frm_bad       (port_bad),
      .frm_short     (port_short),
      .frm_long      (port_long),
      .frm_stray     (port_stray)
  );

  assign port_data = port_head[DATA_W-1:0];
  assign port_par  = port_head[PAR_LSB+:PAR_W];

endmodule

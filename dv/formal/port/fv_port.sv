// Operand port takes only beats that an accepted instruction needs and writes
// each one exactly once, in order, where the framing put it
module fv_port #(
    parameter integer DATA_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire port_run,

    input wire              port_in_valid,
    input wire [DATA_W-1:0] port_in_data,
    input wire              port_in_last,
    input wire [       7:0] port_in_id,

    input wire       port_fill_valid,
    input wire [3:0] port_fill_slot,
    input wire [7:0] port_fill_tag,
    input wire [3:0] port_fill_beats
);

  `include "erm_dpas_defs.vh"

  localparam integer PAR_W = DATA_W / 8;
  localparam integer POS_W = 4;
  localparam [POS_W-1:0] POS_MAX = {POS_W{1'b1}};

  wire              port_in_ready;
  wire              port_write;
  wire [       3:0] port_slot;
  wire [       2:0] port_beat;
  wire [DATA_W-1:0] port_data;
  wire [ PAR_W-1:0] port_par;
  wire              port_done;
  wire              port_bad;
  wire              port_short;
  wire              port_long;
  wire              port_stray;
  wire              port_vote_err;

  erm_stage_buf_port #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_run       (port_run),
      .port_in_valid  (port_in_valid),
      .port_in_ready  (port_in_ready),
      .port_in_data   (port_in_data),
      .port_in_last   (port_in_last),
      .port_in_id     (port_in_id),
      .port_fill_valid(port_fill_valid),
      .port_fill_slot (port_fill_slot),
      .port_fill_tag  (port_fill_tag),
      .port_fill_beats(port_fill_beats),
      .port_write     (port_write),
      .port_slot      (port_slot),
      .port_beat      (port_beat),
      .port_data      (port_data),
      .port_par       (port_par),
      .port_done      (port_done),
      .port_bad       (port_bad),
      .port_short     (port_short),
      .port_long      (port_long),
      .port_stray     (port_stray),
      .port_vote_err  (port_vote_err)
  );

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @* begin
    assume (rst_n == !fv_first);
  end

  wire             fv_fire = port_in_valid & port_in_ready;

  // Reference framing. A packet matches when its first beat carries the
  // pointer's tag, and its beats are numbered from zero. Beats of a matching
  // packet up to the operand's beat count are stored, the rest are dropped.
  reg              fv_open;
  reg              fv_match;
  reg  [POS_W-1:0] fv_pos;
  reg  [      3:0] fv_open_slot;
  reg  [      7:0] fv_open_tag;
  reg  [      3:0] fv_open_beats;

  wire             fv_beat_match = fv_open ? fv_match : port_in_id == port_fill_tag;
  wire [POS_W-1:0] fv_beat_pos = fv_open ? fv_pos : {POS_W{1'b0}};
  wire             fv_beat_keep = fv_beat_match && fv_beat_pos < port_fill_beats;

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
        fv_open_slot  <= port_fill_slot;
        fv_open_tag   <= port_fill_tag;
        fv_open_beats <= port_fill_beats;
      end
    end
  end

  // The sequencer holds a valid pointer of one to eight beats, and does not
  // move it while a packet is open, because it moves only on the done pulse
  always @* begin
    if (port_fill_valid) begin
      assume (port_fill_beats >= 4'd1 && port_fill_beats <= ERM_ROWS_MAX);
    end
    if (rst_n && fv_open && port_fill_valid) begin
      assume (port_fill_slot == fv_open_slot);
      assume (port_fill_tag == fv_open_tag);
      assume (port_fill_beats == fv_open_beats);
    end
  end

  // Beat taken in the previous cycle
  reg              fv_past_keep;
  reg [       3:0] fv_past_slot;
  reg [       2:0] fv_past_beat;
  reg [DATA_W-1:0] fv_past_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_past_keep <= 1'b0;
    end else begin
      fv_past_keep <= fv_fire && fv_beat_keep;
    end
    fv_past_slot <= port_fill_slot;
    fv_past_beat <= fv_beat_pos[2:0];
    fv_past_data <= port_in_data;
  end

  integer byte_idx;
  reg [PAR_W-1:0] fv_past_par;

  always @* begin
    for (byte_idx = 0; byte_idx < PAR_W; byte_idx = byte_idx + 1) begin
      fv_past_par[byte_idx] = ^fv_past_data[8*byte_idx+:8];
    end
  end

  // A beat is taken only for a valid pointer
  always @* begin
    if (rst_n) begin
      assert (!port_in_ready || port_fill_valid);
      assert (!port_in_ready || port_run);
    end
  end

  // Every kept beat is written exactly once, in the next cycle, to its slot
  // and beat, and nothing else is written
  always @* begin
    if (rst_n) begin
      assert (port_write == fv_past_keep);
      if (fv_past_keep) begin
        assert (port_slot == fv_past_slot);
        assert (port_beat == fv_past_beat);
        assert (port_data == fv_past_data);
        assert (port_par == fv_past_par);
      end
    end
  end

  // Packet end and protocol events in the cycle the beat is taken
  wire fv_end = fv_fire && port_in_last;

  always @* begin
    if (rst_n) begin
      assert (port_done == (fv_end && fv_beat_match));
      assert (port_short == (fv_end && fv_beat_match && {1'b0, fv_beat_pos} + 5'd1 < {1'b0, port_fill_beats}));
      assert (port_long == (fv_end && fv_beat_match && fv_beat_pos >= port_fill_beats));
      assert (port_bad == (port_short || port_long));
      assert (port_stray == (fv_fire && !fv_open && !fv_beat_match));
    end
  end

  // No upset, no vote error
  always @* begin
    if (rst_n) begin
      assert (!port_vote_err);
    end
  end

  // Full packet, a long one, a stray one, and a beat per cycle
  always @* begin
    if (rst_n) begin
      cover (port_done && !port_bad && port_fill_beats == ERM_ROWS_MAX);
      cover (port_long);
      cover (port_stray);
      cover (fv_past_keep && fv_fire && fv_beat_keep && port_beat == 3'd1);
    end
  end

endmodule

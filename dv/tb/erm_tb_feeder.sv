// Stream source for one input port: command or AXI4-Stream operand

module erm_tb_feeder
  import erm_tb_pkg::*;
#(
    parameter int W = 512,
    parameter int UW = 1,
    parameter int PORT_ID = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  longint         cycle,
    output logic           valid,
    input  logic           ready,
    output logic   [W-1:0] data,
    output logic           last,
    output logic   [  7:0] tid,
    output logic   [UW-1:0] user
);

  tb_beat_t           queue               [$];

  // Controls set by the test
  int unsigned        stall_percent;
  bit                 hold;
  bit                 no_gap_next;
  logic        [31:0] rng_state;

  // Statistics
  longint             first_handshake;
  longint             last_handshake;
  longint             tlast_cycles        [$];
  logic        [ 7:0] last_tid;
  int                 sent;
  int                 gap_cycles;
  int                 backpressure_cycles;
  bit                 in_packet;

  initial begin
    stall_percent = 0;
    hold = 1'b1;
    no_gap_next = 1'b0;
    rng_state = 32'h1;
    first_handshake = -1;
    last_handshake = -1;
    last_tid = '0;
    sent = 0;
    gap_cycles = 0;
    backpressure_cycles = 0;
    in_packet = 1'b0;
  end

  function automatic void seed(int unsigned value);
    rng_state = value ^ (32'h9E37_79B9 * unsigned'(PORT_ID + 1));
    if (rng_state == 32'd0) rng_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic void push(tb_beat_t beat);
    queue.push_back(beat);
  endfunction

  function automatic void flush();
    queue.delete();
  endfunction

  // Packet started and not closed by the beat now presented
  function automatic bit stays_open();
    return in_packet && !(valid && last);
  endfunction

  function automatic bit done();
    return queue.size() == 0 && !valid;
  endfunction

  // A new beat may start when the port is free after this edge
  always begin
    @(posedge clk or negedge rst_n);
    if (!rst_n) begin
      valid <= 1'b0;
      in_packet = 1'b0;
    end else begin
      if (valid && ready) begin
        sent++;
        in_packet = !last;
        last_tid = tid;
        if (first_handshake < 0) first_handshake = cycle;
        last_handshake = cycle;
        if (last) tlast_cycles.push_back(cycle);
      end
      if (valid && !ready) backpressure_cycles++;

      if (!valid || ready) begin
        if (queue.size() != 0 && !hold &&
            (no_gap_next || (next_random() % 100) >= stall_percent)) begin
          tb_beat_t beat;
          beat = queue.pop_front();
          valid <= 1'b1;
          data  <= beat.data[W-1:0];
          last  <= beat.last;
          tid   <= beat.tid;
          user  <= beat.user[UW-1:0];
          no_gap_next = 1'b0;
        end else begin
          if (queue.size() != 0 && !hold) gap_cycles++;
          valid <= 1'b0;
          // Scramble idle data so that a beat taken without TVALID shows up
          data  <= ~data;
          tid   <= ~tid;
          user  <= ~user;
        end
      end
    end
  end

endmodule

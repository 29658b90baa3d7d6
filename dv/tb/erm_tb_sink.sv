// Result port sink with random TREADY, AXI4-Stream master checks and the receiver's parity check

module erm_tb_sink
  import erm_tb_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  longint         cycle,
    input  logic           valid,
    output logic           ready,
    input  logic   [511:0] data,
    input  logic   [ERM_RUSER_W-1:0] user,
    input  logic           last
);

  int unsigned         stall_percent;
  bit                  hold;

  // Set for a power-up pulse given before the clock starts. The block's
  // outputs then hold their random initial values up to the first rising
  // edge, so the checks skip that edge.
  bit                  skip_edge;
  logic        [ 31:0] rng_state;

  int                  errors;
  int                  stall_cycles;

  // Receiver findings. A parity mismatch, a beat that changed while stalled
  // and nonzero TUSER or TLAST before the first beat are errors of the run
  // while parity_fatal is set. The fault campaign and the output register
  // flip tests clear it and count the findings themselves, because there a
  // flip of the output register is meant to show up exactly like this.
  int                  parity_errors;
  int                  changed_beats;
  int                  reset_value_errors;
  bit                  parity_fatal;

  logic                held_valid;
  logic        [511:0] held_data;
  logic        [ERM_RUSER_W-1:0] held_user;
  logic                held_last;

  // No beat since the last reset, so TUSER and TLAST must be zero
  bit                  quiet_since_reset;
  int                  quiet_cycles_checked;

  initial begin
    stall_percent = 0;
    hold = 1'b1;
    skip_edge = 1'b0;
    rng_state = 32'h5EED_0001;
    errors = 0;
    stall_cycles = 0;
    parity_errors = 0;
    changed_beats = 0;
    reset_value_errors = 0;
    parity_fatal = 1'b1;
    held_valid = 1'b0;
    quiet_since_reset = 1'b0;
    quiet_cycles_checked = 0;
  end

  function automatic void seed(int unsigned value);
    rng_state = value ^ 32'h5EED_0001;
    if (rng_state == 32'd0) rng_state = 32'h1;
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // upar covers TUSER 15:0 and TLAST, each dpar bit its data byte
  function automatic bit parity_ok(logic [511:0] beat_data, logic [ERM_RUSER_W-1:0] beat_user,
                                   logic beat_last);
    if (beat_user[ERM_RU_UPAR_BIT] !== (^beat_user[ERM_RU_META_W-1:0] ^ beat_last)) return 1'b0;
    for (int i = 0; i < 64; i++)
      if (beat_user[ERM_RU_DPAR_LSB+i] !== ^beat_data[8*i+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void finding(string text);
    if (parity_fatal) begin
      $display("ERROR: cycle %0d: %s", cycle, text);
      errors++;
    end
  endfunction

  always begin
    @(posedge clk or negedge rst_n);
    if (!rst_n) begin
      ready <= 1'b0;
      held_valid = 1'b0;
      quiet_since_reset = 1'b1;
    end else if (skip_edge) begin
      skip_edge = 1'b0;
    end else begin
      ready <= !hold && (next_random() % 100) >= stall_percent;
      if (valid && !ready) stall_cycles++;

      // Outputs out of reset
      if (valid) begin
        quiet_since_reset = 1'b0;
      end else if (quiet_since_reset) begin
        quiet_cycles_checked++;
        if (user !== '0 || last !== 1'b0) begin
          reset_value_errors++;
          finding($sformatf("TUSER %h TLAST %b before the first beat out of reset", user, last));
        end
      end

      // End-to-end parity
      if (valid && ready && !parity_ok(data, user, last)) begin
        parity_errors++;
        finding($sformatf("result beat parity mismatch, TUSER %h TLAST %b", user, last));
      end

      // TVALID and the beat hold until the handshake
      if (held_valid) begin
        if (!valid) begin
          $display("ERROR: cycle %0d: m_r_tvalid dropped without a handshake", cycle);
          errors++;
        end else if (data !== held_data || user !== held_user || last !== held_last) begin
          changed_beats++;
          finding("result beat changed while stalled");
        end
      end
      held_valid = valid && !ready;
      held_data  = data;
      held_user  = user;
      held_last  = last;

      if (valid && ($isunknown(user) || $isunknown(last))) begin
        $display("ERROR: cycle %0d: unknown TUSER or TLAST on a valid result beat", cycle);
        errors++;
      end
    end
  end

endmodule

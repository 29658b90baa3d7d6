// Control part netlist beside its RTL in Icarus, stage 0 rows of two instructions
`timescale 1ns / 1ps

module tb_gate_rows;

  parameter integer VARIANT = 1;
  parameter integer LANES = 4;

  localparam integer DP = (VARIANT == 1);
  localparam integer A_W = DP ? 512 : 256;
  localparam integer B_W = 512;
  localparam integer C_W = DP ? 256 : 512;
  localparam integer P_W = LANES * (DP ? 64 : 32);
  localparam integer ROW_W = P_W + P_W / 8;
  localparam integer M_LAT = DP ? 3 : 2;
  localparam integer STEPS = DP ? 7 : 6;
  localparam integer REC_W = 8 * STEPS;
  localparam integer B_BEATS = DP ? 4 : 8;
  // binary64 or BF16, 3 rows, tag 05, then 2 rows with C = 0 and bt, tag 06
  localparam [63:0] CMD_FIRST = DP ? 64'h0005_0028 : 64'h0005_0020;
  localparam [63:0] CMD_CZERO = DP ? 64'h0006_5018 : 64'h0006_5010;
  localparam integer ROWS_EXPECTED = 5;
  localparam integer B_WRITES_EXPECTED = 2 * B_BEATS;
  localparam integer B_WRITE_W = 4 + 3 + 1 + B_W + B_W / 8 + 32 + 4;

  reg              clk = 1'b0;
  reg              rst_n = 1'b1;

  reg              s_cmd_valid = 1'b0;
  reg  [     63:0] s_cmd_data = 64'd0;
  reg              s_a_tvalid = 1'b0;
  reg  [  A_W-1:0] s_a_tdata = {A_W{1'b0}};
  reg              s_a_tlast = 1'b0;
  reg  [     15:0] s_a_tuser = 16'd0;
  reg              s_b_tvalid = 1'b0;
  reg  [  B_W-1:0] s_b_tdata = {B_W{1'b0}};
  reg              s_b_tlast = 1'b0;
  reg  [     31:0] s_b_tuser = 32'd0;
  reg              s_c_tvalid = 1'b0;
  reg  [  C_W-1:0] s_c_tdata = {C_W{1'b0}};
  reg              s_c_tlast = 1'b0;
  reg  [      7:0] s_tid = 8'h00;

  wire             rtl_cmd_ready;
  wire             rtl_a_ready;
  wire             rtl_b_ready;
  wire             rtl_c_ready;
  wire             rtl_bwr_valid;
  wire [      3:0] rtl_bwr_slot;
  wire [      2:0] rtl_bwr_beat;
  wire             rtl_bwr_bt;
  wire [  B_W-1:0] rtl_bwr_data;
  wire [B_W/8-1:0] rtl_bwr_par;
  wire [     31:0] rtl_bwr_scale;
  wire [      3:0] rtl_bwr_spar;
  wire [     51:0] rtl_sb;
  wire [  A_W-1:0] rtl_a_row;
  wire [A_W/8-1:0] rtl_apar_row;
  wire [     15:0] rtl_ascale_row;
  wire [      1:0] rtl_aspar_row;
  wire [  P_W-1:0] rtl_c_row;
  wire [P_W/8-1:0] rtl_cpar_row;
  wire             gate_cmd_ready;
  wire             gate_a_ready;
  wire             gate_b_ready;
  wire             gate_c_ready;
  wire             gate_bwr_valid;
  wire [      3:0] gate_bwr_slot;
  wire [      2:0] gate_bwr_beat;
  wire             gate_bwr_bt;
  wire [  B_W-1:0] gate_bwr_data;
  wire [B_W/8-1:0] gate_bwr_par;
  wire [     31:0] gate_bwr_scale;
  wire [      3:0] gate_bwr_spar;
  wire [     51:0] gate_sb;
  wire [  A_W-1:0] gate_a_row;
  wire [A_W/8-1:0] gate_apar_row;
  wire [     15:0] gate_ascale_row;
  wire [      1:0] gate_aspar_row;
  wire [  P_W-1:0] gate_c_row;
  wire [P_W/8-1:0] gate_cpar_row;

  always #5 clk = ~clk;

  erm_ctl #(
      .VARIANT(VARIANT),
      .LANES  (LANES)
  ) u_rtl (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (rtl_cmd_ready),
      .s_cmd_data     (s_cmd_data),
      .s_a_tvalid     (s_a_tvalid),
      .s_a_tready     (rtl_a_ready),
      .s_a_tdata      (s_a_tdata),
      .s_a_tlast      (s_a_tlast),
      .s_a_tid        (s_tid),
      .s_a_tuser      (s_a_tuser),
      .s_b_tvalid     (s_b_tvalid),
      .s_b_tready     (rtl_b_ready),
      .s_b_tdata      (s_b_tdata),
      .s_b_tlast      (s_b_tlast),
      .s_b_tid        (s_tid),
      .s_b_tuser      (s_b_tuser),
      .s_c_tvalid     (s_c_tvalid),
      .s_c_tready     (rtl_c_ready),
      .s_c_tdata      (s_c_tdata),
      .s_c_tlast      (s_c_tlast),
      .s_c_tid        (s_tid),
      .m_r_tvalid     (),
      .m_r_tready     (1'b1),
      .m_r_tdata      (),
      .m_r_tuser      (),
      .m_r_tlast      (),
      .psel           (1'b0),
      .penable        (1'b0),
      .pwrite         (1'b0),
      .paddr          (12'd0),
      .pwdata         (32'd0),
      .pstrb          (4'd0),
      .prdata         (),
      .pready         (),
      .pslverr        (),
      .irq            (),
      .rst_n_sync     (),
      .sbuf_bwr_valid (rtl_bwr_valid),
      .sbuf_bwr_slot  (rtl_bwr_slot),
      .sbuf_bwr_beat  (rtl_bwr_beat),
      .sbuf_bwr_bt    (rtl_bwr_bt),
      .sbuf_bwr_data  (rtl_bwr_data),
      .sbuf_bwr_par   (rtl_bwr_par),
      .sbuf_bwr_scale (rtl_bwr_scale),
      .sbuf_bwr_spar  (rtl_bwr_spar),
      .seq_sb         (rtl_sb),
      .sbuf_a_row     (rtl_a_row),
      .sbuf_apar_row  (rtl_apar_row),
      .sbuf_ascale_row(rtl_ascale_row),
      .sbuf_aspar_row (rtl_aspar_row),
      .sbuf_c_row     (rtl_c_row),
      .sbuf_cpar_row  (rtl_cpar_row),
      .drn_sb_in      (52'd0),
      .drn_p_in       ({P_W{1'b0}}),
      .drn_ppar_in    ({P_W / 8{1'b0}}),
      .drn_flags_in   (4'd0),
      .drn_failed_in  (1'b0),
      .drn_fpar_in    (1'b0),
      .stg_rec_det    ({REC_W{1'b0}}),
      .stg_rec_lane   ({4 * REC_W{1'b0}}),
      .stg_rec_type   ({4 * REC_W{1'b0}})
  );

  erm_ctl_netlist u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (gate_cmd_ready),
      .s_cmd_data     (s_cmd_data),
      .s_a_tvalid     (s_a_tvalid),
      .s_a_tready     (gate_a_ready),
      .s_a_tdata      (s_a_tdata),
      .s_a_tlast      (s_a_tlast),
      .s_a_tid        (s_tid),
      .s_a_tuser      (s_a_tuser),
      .s_b_tvalid     (s_b_tvalid),
      .s_b_tready     (gate_b_ready),
      .s_b_tdata      (s_b_tdata),
      .s_b_tlast      (s_b_tlast),
      .s_b_tid        (s_tid),
      .s_b_tuser      (s_b_tuser),
      .s_c_tvalid     (s_c_tvalid),
      .s_c_tready     (gate_c_ready),
      .s_c_tdata      (s_c_tdata),
      .s_c_tlast      (s_c_tlast),
      .s_c_tid        (s_tid),
      .m_r_tvalid     (),
      .m_r_tready     (1'b1),
      .m_r_tdata      (),
      .m_r_tuser      (),
      .m_r_tlast      (),
      .psel           (1'b0),
      .penable        (1'b0),
      .pwrite         (1'b0),
      .paddr          (12'd0),
      .pwdata         (32'd0),
      .pstrb          (4'd0),
      .prdata         (),
      .pready         (),
      .pslverr        (),
      .irq            (),
      .rst_n_sync     (),
      .sbuf_bwr_valid (gate_bwr_valid),
      .sbuf_bwr_slot  (gate_bwr_slot),
      .sbuf_bwr_beat  (gate_bwr_beat),
      .sbuf_bwr_bt    (gate_bwr_bt),
      .sbuf_bwr_data  (gate_bwr_data),
      .sbuf_bwr_par   (gate_bwr_par),
      .sbuf_bwr_scale (gate_bwr_scale),
      .sbuf_bwr_spar  (gate_bwr_spar),
      .seq_sb         (gate_sb),
      .sbuf_a_row     (gate_a_row),
      .sbuf_apar_row  (gate_apar_row),
      .sbuf_ascale_row(gate_ascale_row),
      .sbuf_aspar_row (gate_aspar_row),
      .sbuf_c_row     (gate_c_row),
      .sbuf_cpar_row  (gate_cpar_row),
      .drn_sb_in      (52'd0),
      .drn_p_in       ({P_W{1'b0}}),
      .drn_ppar_in    ({P_W / 8{1'b0}}),
      .drn_flags_in   (4'd0),
      .drn_failed_in  (1'b0),
      .drn_fpar_in    (1'b0),
      .stg_rec_det    ({REC_W{1'b0}}),
      .stg_rec_lane   ({4 * REC_W{1'b0}}),
      .stg_rec_type   ({4 * REC_W{1'b0}})
  );

  localparam integer X_W = (ROW_W > B_WRITE_W) ? ROW_W : B_WRITE_W;

  function integer count_x;
    input [X_W-1:0] value;
    integer idx;
    begin
      count_x = 0;
      for (idx = 0; idx < X_W; idx = idx + 1) begin
        if (value[idx] === 1'bx) count_x = count_x + 1;
      end
    end
  endfunction

  // Row checks, A at M0 and C at P0
  wire [B_WRITE_W-1:0] rtl_b_write = {
    rtl_bwr_slot, rtl_bwr_beat, rtl_bwr_bt, rtl_bwr_data, rtl_bwr_par, rtl_bwr_scale, rtl_bwr_spar
  };
  wire [B_WRITE_W-1:0] gate_b_write = {
    gate_bwr_slot,
    gate_bwr_beat,
    gate_bwr_bt,
    gate_bwr_data,
    gate_bwr_par,
    gate_bwr_scale,
    gate_bwr_spar
  };
  wire [A_W+A_W/8+17:0] rtl_a_full = {rtl_a_row, rtl_apar_row, rtl_ascale_row, rtl_aspar_row};
  wire [A_W+A_W/8+17:0] gate_a_full = {gate_a_row, gate_apar_row, gate_ascale_row, gate_aspar_row};

  integer cycle = 0;
  integer errors = 0;
  integer rows_seen = 0;
  integer b_writes = 0;
  integer b_writes_bt = 0;
  reg [M_LAT-1:0] c_due = {M_LAT{1'b0}};
  reg [M_LAT-1:0] c_zero_due = {M_LAT{1'b0}};
  reg czero_now = 1'b0;
  integer wait_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    c_due <= {c_due[M_LAT-2:0], rtl_sb[0]};
    c_zero_due <= {c_zero_due[M_LAT-2:0], czero_now};

    if (rst_n && rtl_sb !== gate_sb) begin
      $display("cycle %0d: seq_sb differs", cycle);
      errors = errors + 1;
    end

    if (rst_n && rtl_bwr_valid !== gate_bwr_valid) begin
      $display("cycle %0d: sbuf_bwr_valid differs", cycle);
      errors = errors + 1;
    end

    if (rtl_bwr_valid) begin
      b_writes = b_writes + 1;
      if (rtl_bwr_bt === 1'b1) b_writes_bt = b_writes_bt + 1;
      $display("cycle %0d: held B write slot %0d beat %0d bt %b scale %h, %0s", cycle,
               rtl_bwr_slot, rtl_bwr_beat, rtl_bwr_bt, rtl_bwr_scale,
               rtl_b_write === gate_b_write ? "equal" : "differs");
      if (rtl_b_write !== gate_b_write || count_x(rtl_b_write) != 0) errors = errors + 1;
    end

    if (rtl_sb[0]) begin
      $display("cycle %0d, M0: A row %0s, C register holds %0d X bits (RTL) and %0d (netlist)",
               cycle, rtl_a_full === gate_a_full ? "equal" : "differs", count_x(
               {rtl_cpar_row, rtl_c_row}), count_x({gate_cpar_row, gate_c_row}));
      if (rtl_a_full !== gate_a_full || ^rtl_a_full === 1'bx) errors = errors + 1;
    end

    if (c_due[M_LAT-1]) begin
      rows_seen = rows_seen + 1;
      $display("cycle %0d, P0: C row %0s%0s", cycle,
               {rtl_c_row, rtl_cpar_row} === {gate_c_row, gate_cpar_row} ? "equal" : "differs",
               c_zero_due[M_LAT-1] ? ", C = 0" : "");
      if ({rtl_c_row, rtl_cpar_row} !== {gate_c_row, gate_cpar_row} || count_x(
              {rtl_cpar_row, rtl_c_row}
          ) != 0)
        errors = errors + 1;
      if (c_zero_due[M_LAT-1] && {rtl_c_row, rtl_cpar_row} !== {ROW_W{1'b0}}) errors = errors + 1;
    end
  end

  // Streams, one beat per handshake
  task send_command;
    input [63:0] data;
    begin
      s_cmd_valid <= 1'b1;
      s_cmd_data  <= data;
      @(posedge clk);
      while (!rtl_cmd_ready) @(posedge clk);
      s_cmd_valid <= 1'b0;
    end
  endtask

  task send_a;
    input [7:0] tag;
    input integer beats;
    integer beat;
    begin
      for (beat = 0; beat < beats; beat = beat + 1) begin
        s_a_tvalid <= 1'b1;
        s_a_tdata  <= {A_W / 32{tag, 8'h0a, 8'h00, beat[7:0]}};
        s_a_tlast  <= (beat == beats - 1);
        s_a_tuser  <= {8'h70 + beat[7:0], tag};
        @(posedge clk);
        while (!rtl_a_ready) @(posedge clk);
      end
      s_a_tvalid <= 1'b0;
    end
  endtask

  task send_b;
    input [7:0] tag;
    integer beat;
    begin
      for (beat = 0; beat < B_BEATS; beat = beat + 1) begin
        s_b_tvalid <= 1'b1;
        s_b_tdata  <= {16{tag, 8'h0b, 8'h00, beat[7:0]}};
        s_b_tlast  <= (beat == B_BEATS - 1);
        s_b_tuser  <= {tag, 8'h7b, 8'h60 + beat[7:0], 8'h7f - beat[7:0]};
        @(posedge clk);
        while (!rtl_b_ready) @(posedge clk);
      end
      s_b_tvalid <= 1'b0;
    end
  endtask

  task send_c;
    input [7:0] tag;
    input integer beats;
    integer beat;
    begin
      for (beat = 0; beat < beats; beat = beat + 1) begin
        s_c_tvalid <= 1'b1;
        s_c_tdata  <= {C_W / 32{tag, 8'h0c, 8'h00, beat[7:0]}};
        s_c_tlast  <= (beat == beats - 1);
        @(posedge clk);
        while (!rtl_c_ready) @(posedge clk);
      end
      s_c_tvalid <= 1'b0;
    end
  endtask

  // The C = 0 bit of the row at M0 is taken from the issue two cycles before
  always @(posedge clk) czero_now <= u_rtl.u_stage_buf.sbuf_c_zero[0];

  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    s_tid <= 8'h05;
    send_command(CMD_FIRST);
    fork
      send_a(8'h05, 3);
      send_b(8'h05);
      send_c(8'h05, 3);
    join
    s_tid <= 8'h06;
    send_command(CMD_CZERO);
    fork
      send_a(8'h06, 2);
      send_b(8'h06);
    join

    // Stop before the drain's bounded wait restarts the rows, which never come
    // back because the stage array is not here
    wait_cycles = 0;
    while (rows_seen < ROWS_EXPECTED && wait_cycles < 30) begin
      @(posedge clk);
      wait_cycles = wait_cycles + 1;
    end
    repeat (2) @(posedge clk);
    if (rows_seen != ROWS_EXPECTED) begin
      $display("%0d rows reached P0, expected %0d", rows_seen, ROWS_EXPECTED);
      errors = errors + 1;
    end
    if (b_writes != B_WRITES_EXPECTED || b_writes_bt != B_BEATS) begin
      $display("%0d held B writes, %0d with bt, expected %0d and %0d", b_writes, b_writes_bt,
               B_WRITES_EXPECTED, B_BEATS);
      errors = errors + 1;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

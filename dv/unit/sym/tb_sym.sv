// Lane and row symmetry of the LP block at reduced size with its own cells.
// Copy 1 takes random instructions, copy 2 the same with two lane columns of
// B and C exchanged, and copy 3 the same with two rows of A and C exchanged in
// every instruction. The block scales move with their lanes and rows. The
// symmetry checkers of the proofs compare the results.
// Stochastic rounding stays off (sr = 0) with a random seed, because its
// random value depends on the row and the lane and so is outside both
// symmetries.
module tb_sym #(
    parameter int LANES  = 2,
    parameter int STAGES = 1
);

  `include "erm_dpas_defs.vh"

  localparam int LANE_W = 32;
  localparam int A_W = ERM_A_W_LP;
  localparam int B_W = ERM_B_W;
  localparam int C_W = ERM_C_W_LP;
  localparam int MAX_CMD = 400;
  localparam int HANG_CYCLES = 20000;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // Reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // Instructions
  int num_cmd;
  logic [63:0] cmd_word[MAX_CMD];
  int cmd_rows[MAX_CMD];
  logic [A_W-1:0] a_rows[MAX_CMD][8];
  logic [ERM_A_USER_W-1:0] a_scales[MAX_CMD][8];
  logic [B_W-1:0] b_beats[MAX_CMD][8];
  logic [ERM_B_USER_W-1:0] b_scales[MAX_CMD][8];
  logic [C_W-1:0] c_rows[MAX_CMD][8];
  logic [2:0] row1[MAX_CMD];
  logic [2:0] row2[MAX_CMD];
  logic [3:0] lane1;
  logic [3:0] lane2;

  // Every LP format, with mx on half of the commands that allow it
  localparam logic [3:0] FORMATS[9] = '{
      ERM_FMT_BF16,
      ERM_FMT_FP16,
      ERM_FMT_E4M3,
      ERM_FMT_E5M2,
      ERM_FMT_INT8,
      ERM_FMT_INT4,
      ERM_FMT_E2M1,
      ERM_FMT_E2M3,
      ERM_FMT_E3M2
  };

  function automatic logic [63:0] random_cmd(int index, int rows);
    logic [63:0] word = 64'd0;
    logic [ 3:0] fmt = FORMATS[$urandom_range(0, 8)];
    word[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W] = fmt;
    word[ERM_CMD_BT_BIT] = 1'($urandom);
    word[ERM_CMD_MX_BIT] = fmt != ERM_FMT_BF16 && fmt != ERM_FMT_FP16 && fmt != ERM_FMT_INT4 &&
        1'($urandom);
    word[ERM_CMD_REP_LSB+:ERM_CMD_REP_W] = 3'(rows - 1);
    word[ERM_CMD_INFLUSH_BIT] = 1'($urandom);
    word[ERM_CMD_OUTFLUSH_BIT] = 1'($urandom);
    word[ERM_CMD_ASIGNED_BIT] = 1'($urandom);
    word[ERM_CMD_BSIGNED_BIT] = 1'($urandom);
    word[ERM_CMD_CZERO_BIT] = $urandom_range(0, 3) == 0;
    word[ERM_CMD_TAG_LSB+:ERM_TAG_W] = 8'(index);
    word[ERM_CMD_SEED_LSB+:ERM_CMD_SEED_W] = 16'($urandom);
    return word;
  endfunction

  function automatic logic [511:0] random_beat();
    logic [511:0] beat;
    for (int w = 0; w < 16; w++) beat[32*w+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [511:0] swap_lanes(logic [511:0] beat);
    logic [511:0] swapped = beat;
    swapped[lane1*LANE_W+:LANE_W] = beat[lane2*LANE_W+:LANE_W];
    swapped[lane2*LANE_W+:LANE_W] = beat[lane1*LANE_W+:LANE_W];
    return swapped;
  endfunction

  function automatic int lane_map(int lane);
    if (lane == int'(lane1)) return int'(lane2);
    if (lane == int'(lane2)) return int'(lane1);
    return lane;
  endfunction

  // B beat of copy 2. With bt, beat j holds lanes 2j and 2j+1 of every
  // stage in its two halves, so the exchange moves halves between beats.
  function automatic logic [511:0] swapped_b_beat(int index, int beat);
    logic [511:0] swapped;
    if (!cmd_word[index][ERM_CMD_BT_BIT]) return swap_lanes(b_beats[index][beat]);
    swapped = b_beats[index][beat];
    for (int half = 0; half < 2; half++) begin
      int from;
      from = lane_map(2 * beat + half);
      swapped[256*half+:256] = b_beats[index][from/2][256*(from%2)+:256];
    end
    return swapped;
  endfunction

  // The scales of lane l are bits 16(l%2)+15:16(l%2) of beat l/2 in both
  // layouts
  function automatic logic [ERM_B_USER_W-1:0] swapped_b_scales(int index, int beat);
    logic [ERM_B_USER_W-1:0] swapped;
    for (int half = 0; half < 2; half++) begin
      int from;
      from = lane_map(2 * beat + half);
      swapped[16*half+:16] = b_scales[index][from/2][16*(from%2)+:16];
    end
    return swapped;
  endfunction

  function automatic int row_map(int index, int row);
    if (row == int'(row1[index])) return int'(row2[index]);
    if (row == int'(row2[index])) return int'(row1[index]);
    return row;
  endfunction

  // Handshakes, shared by the copies and advanced on copy 1
  logic cmd_valid;
  logic a_valid;
  logic b_valid;
  logic c_valid;
  logic r_ready;
  logic [63:0] cmd_data;
  logic [7:0] a_id;
  logic [7:0] b_id;
  logic [7:0] c_id;
  logic a_last;
  logic b_last;
  logic c_last;

  logic one_cmd_ready;
  logic one_a_ready;
  logic one_b_ready;
  logic one_c_ready;
  logic two_cmd_ready;
  logic two_a_ready;
  logic two_b_ready;
  logic two_c_ready;
  logic three_cmd_ready;
  logic three_a_ready;
  logic three_b_ready;
  logic three_c_ready;

  int cmd_next;
  int a_cmd;
  int a_beat;
  int b_cmd;
  int b_beat;
  int c_cmd;
  int c_beat;
  int valid_pct;
  int ready_pct;

  // C packets are sent only for instructions without C = 0
  function automatic int next_c(int index);
    while (index < num_cmd && cmd_word[index][ERM_CMD_CZERO_BIT]) index++;
    return index;
  endfunction

  assign cmd_data = cmd_word[cmd_next];
  assign a_id = 8'(a_cmd);
  assign b_id = 8'(b_cmd);
  assign c_id = 8'(c_cmd);
  assign a_last = a_beat == cmd_rows[a_cmd] - 1;
  assign b_last = b_beat == 7;
  assign c_last = c_beat == cmd_rows[c_cmd] - 1;

  wire [A_W-1:0] one_a_data = a_rows[a_cmd][a_beat];
  wire [A_W-1:0] three_a_data = a_rows[a_cmd][row_map(a_cmd, a_beat)];
  wire [ERM_A_USER_W-1:0] one_a_user = a_scales[a_cmd][a_beat];
  wire [ERM_A_USER_W-1:0] three_a_user = a_scales[a_cmd][row_map(a_cmd, a_beat)];
  wire [B_W-1:0] one_b_data = b_beats[b_cmd][b_beat];
  wire [B_W-1:0] two_b_data = swapped_b_beat(b_cmd, b_beat);
  wire [ERM_B_USER_W-1:0] one_b_user = b_scales[b_cmd][b_beat];
  wire [ERM_B_USER_W-1:0] two_b_user = swapped_b_scales(b_cmd, b_beat);
  wire [C_W-1:0] one_c_data = c_rows[c_cmd][c_beat];
  wire [C_W-1:0] two_c_data = swap_lanes(c_rows[c_cmd][c_beat]);
  wire [C_W-1:0] three_c_data = c_rows[c_cmd][row_map(c_cmd, c_beat)];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_next <= 0;
      a_cmd <= 0;
      a_beat <= 0;
      b_cmd <= 0;
      b_beat <= 0;
      c_cmd <= next_c(0);
      c_beat <= 0;
    end else begin
      if (cmd_valid && one_cmd_ready) cmd_next <= cmd_next + 1;
      if (a_valid && one_a_ready) begin
        a_beat <= a_last ? 0 : a_beat + 1;
        if (a_last) a_cmd <= a_cmd + 1;
      end
      if (b_valid && one_b_ready) begin
        b_beat <= b_last ? 0 : b_beat + 1;
        if (b_last) b_cmd <= b_cmd + 1;
      end
      if (c_valid && one_c_ready) begin
        c_beat <= c_last ? 0 : c_beat + 1;
        if (c_last) c_cmd <= next_c(c_cmd + 1);
      end
    end
  end

  // Valid drops only after a transfer, as AXI requires
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      c_valid   <= 1'b0;
    end else begin
      if (!cmd_valid || one_cmd_ready) begin
        cmd_valid <= (cmd_next + int'(cmd_valid && one_cmd_ready)) < num_cmd &&
            $urandom_range(0, 99) < valid_pct;
      end
      if (!a_valid || one_a_ready) begin
        a_valid <= (a_cmd + int'(a_valid && one_a_ready && a_last)) < num_cmd &&
            $urandom_range(0, 99) < valid_pct;
      end
      if (!b_valid || one_b_ready) begin
        b_valid <= (b_cmd + int'(b_valid && one_b_ready && b_last)) < num_cmd &&
            $urandom_range(0, 99) < valid_pct;
      end
      if (!c_valid || one_c_ready) begin
        c_valid <= (c_valid && one_c_ready && c_last ? next_c(c_cmd + 1) : c_cmd) < num_cmd &&
            $urandom_range(0, 99) < valid_pct;
      end
    end
    r_ready <= $urandom_range(0, 99) < ready_pct;
  end

  // Results
  logic one_r_valid;
  logic [511:0] one_r_data;
  logic [80:0] one_r_user;
  logic one_r_last;
  logic two_r_valid;
  logic [511:0] two_r_data;
  logic [80:0] two_r_user;
  logic two_r_last;
  logic three_r_valid;
  logic [511:0] three_r_data;
  logic [80:0] three_r_user;
  logic three_r_last;

  // Row pair of the instruction now draining
  int r_cmd;
  int beats;
  int poisoned;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_cmd <= 0;
      beats <= 0;
      poisoned <= 0;
    end else if (one_r_valid && r_ready) begin
      beats <= beats + 1;
      if (one_r_user[ERM_RU_POISON_BIT]) poisoned <= poisoned + 1;
      if (one_r_last) r_cmd <= r_cmd + 1;
    end
  end

  // Register outputs, unused
  logic [31:0] prdata  [3];
  logic [ 2:0] pready;
  logic [ 2:0] pslverr;
  logic [ 2:0] irq;

  // Copies
  erm_dpas #(
      .VARIANT(ERM_VARIANT_LP),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_one (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(one_cmd_ready),
      .s_cmd_data (cmd_data),
      .s_a_tvalid (a_valid),
      .s_a_tready (one_a_ready),
      .s_a_tdata  (one_a_data),
      .s_a_tuser  (one_a_user),
      .s_a_tlast  (a_last),
      .s_a_tid    (a_id),
      .s_b_tvalid (b_valid),
      .s_b_tready (one_b_ready),
      .s_b_tdata  (one_b_data),
      .s_b_tuser  (one_b_user),
      .s_b_tlast  (b_last),
      .s_b_tid    (b_id),
      .s_c_tvalid (c_valid),
      .s_c_tready (one_c_ready),
      .s_c_tdata  (one_c_data),
      .s_c_tlast  (c_last),
      .s_c_tid    (c_id),
      .m_r_tvalid (one_r_valid),
      .m_r_tready (r_ready),
      .m_r_tdata  (one_r_data),
      .m_r_tuser  (one_r_user),
      .m_r_tlast  (one_r_last),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (12'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata[0]),
      .pready     (pready[0]),
      .pslverr    (pslverr[0]),
      .irq        (irq[0])
  );

  erm_dpas #(
      .VARIANT(ERM_VARIANT_LP),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_two (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(two_cmd_ready),
      .s_cmd_data (cmd_data),
      .s_a_tvalid (a_valid),
      .s_a_tready (two_a_ready),
      .s_a_tdata  (one_a_data),
      .s_a_tuser  (one_a_user),
      .s_a_tlast  (a_last),
      .s_a_tid    (a_id),
      .s_b_tvalid (b_valid),
      .s_b_tready (two_b_ready),
      .s_b_tdata  (two_b_data),
      .s_b_tuser  (two_b_user),
      .s_b_tlast  (b_last),
      .s_b_tid    (b_id),
      .s_c_tvalid (c_valid),
      .s_c_tready (two_c_ready),
      .s_c_tdata  (two_c_data),
      .s_c_tlast  (c_last),
      .s_c_tid    (c_id),
      .m_r_tvalid (two_r_valid),
      .m_r_tready (r_ready),
      .m_r_tdata  (two_r_data),
      .m_r_tuser  (two_r_user),
      .m_r_tlast  (two_r_last),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (12'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata[1]),
      .pready     (pready[1]),
      .pslverr    (pslverr[1]),
      .irq        (irq[1])
  );

  erm_dpas #(
      .VARIANT(ERM_VARIANT_LP),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_three (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(three_cmd_ready),
      .s_cmd_data (cmd_data),
      .s_a_tvalid (a_valid),
      .s_a_tready (three_a_ready),
      .s_a_tdata  (three_a_data),
      .s_a_tuser  (three_a_user),
      .s_a_tlast  (a_last),
      .s_a_tid    (a_id),
      .s_b_tvalid (b_valid),
      .s_b_tready (three_b_ready),
      .s_b_tdata  (one_b_data),
      .s_b_tuser  (one_b_user),
      .s_b_tlast  (b_last),
      .s_b_tid    (b_id),
      .s_c_tvalid (c_valid),
      .s_c_tready (three_c_ready),
      .s_c_tdata  (three_c_data),
      .s_c_tlast  (c_last),
      .s_c_tid    (c_id),
      .m_r_tvalid (three_r_valid),
      .m_r_tready (r_ready),
      .m_r_tdata  (three_r_data),
      .m_r_tuser  (three_r_user),
      .m_r_tlast  (three_r_last),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (12'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata[2]),
      .pready     (pready[2]),
      .pslverr    (pslverr[2]),
      .irq        (irq[2])
  );

  // Checkers
  sym_check #(
      .MODE  (0),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_column (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_lane1    (lane1),
      .sym_lane2    (lane2),
      .sym_row1     (3'd0),
      .sym_row2     (3'd0),
      .one_cmd_ready(one_cmd_ready),
      .two_cmd_ready(two_cmd_ready),
      .one_op_ready ({one_c_ready, one_b_ready, one_a_ready}),
      .two_op_ready ({two_c_ready, two_b_ready, two_a_ready}),
      .r_tready     (r_ready),
      .one_r_tvalid (one_r_valid),
      .one_r_tdata  (one_r_data),
      .one_r_tuser  (one_r_user),
      .one_r_tlast  (one_r_last),
      .two_r_tvalid (two_r_valid),
      .two_r_tdata  (two_r_data),
      .two_r_tuser  (two_r_user),
      .two_r_tlast  (two_r_last)
  );

  sym_check #(
      .MODE  (1),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_row (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_lane1    (4'd0),
      .sym_lane2    (4'd0),
      .sym_row1     (row1[r_cmd]),
      .sym_row2     (row2[r_cmd]),
      .one_cmd_ready(one_cmd_ready),
      .two_cmd_ready(three_cmd_ready),
      .one_op_ready ({one_c_ready, one_b_ready, one_a_ready}),
      .two_op_ready ({three_c_ready, three_b_ready, three_a_ready}),
      .r_tready     (r_ready),
      .one_r_tvalid (one_r_valid),
      .one_r_tdata  (one_r_data),
      .one_r_tuser  (one_r_user),
      .one_r_tlast  (one_r_last),
      .two_r_tvalid (three_r_valid),
      .two_r_tdata  (three_r_data),
      .two_r_tuser  (three_r_user),
      .two_r_tlast  (three_r_last)
  );

  // Exchanges that changed a result, so the run shows the checks had work
  int column_diff;
  int row_diff;

  always @(posedge clk) begin
    if (!rst_n) begin
      column_diff <= 0;
      row_diff <= 0;
    end else if (one_r_valid && r_ready && !one_r_user[ERM_RU_POISON_BIT]) begin
      if (one_r_data != two_r_data) column_diff <= column_diff + 1;
      if (one_r_data != three_r_data) row_diff <= row_diff + 1;
    end
  end

  // Test
  int seed;
  int total_rows;
  int int4_cmds;
  int bt_cmds;
  int mx_cmds;
  int cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cmds=%d", num_cmd)) num_cmd = 300;
    if (num_cmd >= MAX_CMD) num_cmd = MAX_CMD - 1;
    valid_pct = 80;
    ready_pct = 75;

    lane1 = 4'($urandom_range(0, LANES - 1));
    lane2 = 4'((int'(lane1) + $urandom_range(1, LANES - 1)) % LANES);
    total_rows = 0;
    int4_cmds = 0;
    bt_cmds = 0;
    mx_cmds = 0;
    for (int index = 0; index < num_cmd; index++) begin
      cmd_rows[index] = $urandom_range(1, 8);
      cmd_word[index] = random_cmd(index, cmd_rows[index]);
      row1[index] = 3'($urandom_range(0, cmd_rows[index] - 1));
      row2[index] = 3'($urandom_range(0, cmd_rows[index] - 1));
      total_rows += cmd_rows[index];
      if (cmd_word[index][ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W] == ERM_FMT_INT4) int4_cmds++;
      bt_cmds += int'(cmd_word[index][ERM_CMD_BT_BIT]);
      mx_cmds += int'(cmd_word[index][ERM_CMD_MX_BIT]);
      for (int beat = 0; beat < 8; beat++) begin
        a_rows[index][beat]   = A_W'(random_beat());
        a_scales[index][beat] = 16'($urandom);
        b_beats[index][beat]  = random_beat();
        b_scales[index][beat] = $urandom;
        c_rows[index][beat]   = random_beat();
      end
    end
    $display(
        "tb_sym: %0d instructions (%0d INT4, %0d bt, %0d mx), %0d rows, lanes %0d and %0d exchanged",
        num_cmd, int4_cmds, bt_cmds, mx_cmds, total_rows, lane1, lane2);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    cycles = 0;
    while (r_cmd < num_cmd && cycles < HANG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    repeat (4) @(posedge clk);

    $display(
        "tb_sym: %0d beats in %0d cycles, %0d poisoned, %0d changed by the lane exchange, %0d by the row exchange",
        beats, cycles, poisoned, column_diff, row_diff);
    if (r_cmd == num_cmd && beats == total_rows && poisoned == 0 && column_diff > 0 &&
        row_diff > 0 && int4_cmds > 0 && bt_cmds > 0 && mx_cmds > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

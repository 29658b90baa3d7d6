// Two copies of the LP block at reduced size, copy 2 given the operands of
// copy 1 with two lane columns (MODE 0) or two rows (MODE 1) exchanged, block
// scales included. The command is free apart from rep and sr, so both B
// layouts and mx are covered.
module fv_sym #(
    parameter integer MODE   = 0,
    parameter integer LANES  = 2,
    parameter integer STAGES = 1,
    // Exchanged lanes and rows
    parameter integer LANE1  = 0,
    parameter integer LANE2  = 1,
    parameter integer ROW1   = 0,
    parameter integer ROW2   = 1,
    // Largest instruction, in rows
    parameter integer ROWS   = 2,
    // Operand bits inside the reduced array, not to be overridden
    parameter integer A_USED = STAGES * 32,
    parameter integer B_USED = LANES * 32,
    parameter integer C_USED = LANES * 32
) (
    input wire clk,

    // Handshake timing, the same for both copies
    input wire fv_cmd_valid,
    input wire fv_a_valid,
    input wire fv_b_valid,
    input wire fv_c_valid,
    input wire fv_r_ready,

    // Operand values, held from the first cycle
    input wire [             63:0] fv_cmd_in,
    input wire [     8*A_USED-1:0] fv_a_in,
    input wire [STAGES*B_USED-1:0] fv_b_in,
    input wire [     8*C_USED-1:0] fv_c_in,

    // Block scales, 16 bits per A row and per B lane, held from the first cycle
    input wire [    8*16-1:0] fv_as_in,
    input wire [LANES*16-1:0] fv_bs_in,

    // APB, free in every cycle and the same for both copies
    input wire        fv_psel,
    input wire        fv_penable,
    input wire        fv_pwrite,
    input wire [11:0] fv_paddr,
    input wire [31:0] fv_pwdata,
    input wire [ 3:0] fv_pstrb,
    input wire [ 2:0] fv_pprot
);

  `include "erm_dpas_defs.vh"

  localparam integer MODE_COLUMN = 0;
  localparam integer MODE_ROW = 1;
  localparam integer LANE_W = 32;
  localparam integer A_W = ERM_A_W_LP;
  localparam integer B_W = ERM_B_W;
  localparam integer C_W = ERM_C_W_LP;

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  wire rst_n = !fv_first;

  // Constants, loaded in the first cycle
  reg [63:0] fv_cmd;
  reg [8*A_USED-1:0] fv_a;
  reg [STAGES*B_USED-1:0] fv_b;
  reg [8*C_USED-1:0] fv_c;
  reg [8*16-1:0] fv_as;
  reg [LANES*16-1:0] fv_bs;

  always @(posedge clk) begin
    if (fv_first) begin
      fv_cmd <= fv_cmd_in;
      fv_a   <= fv_a_in;
      fv_b   <= fv_b_in;
      fv_c   <= fv_c_in;
      fv_as  <= fv_as_in;
      fv_bs  <= fv_bs_in;
    end
  end

  wire [2:0] fv_rep = fv_cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W];
  wire [7:0] fv_tag = fv_cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W];
  wire fv_bt = fv_cmd[ERM_CMD_BT_BIT];

  // The exchange is fixed, so that the two copies stay alike bit for bit and
  // the solver can merge them
  wire [3:0] fv_lane1 = LANE1;
  wire [3:0] fv_lane2 = LANE2;
  wire [2:0] fv_row1 = ROW1;
  wire [2:0] fv_row2 = ROW2;

  // Rows inside the instruction, and at most ROWS of them so that the depth
  // reaches the last beat. Stochastic rounding stays off, because its random
  // value depends on the row and lane, so the results of an exchanged pair
  // differ by design. The seed is still free and travels in the sideband.
  always @* begin
    if (!fv_first) begin
      assume (fv_rep < ROWS);
      assume (!fv_cmd[ERM_CMD_SR_BIT]);
      if (MODE == MODE_ROW) assume (fv_row1 <= fv_rep && fv_row2 <= fv_rep);
    end
  end

  // Copy 1 outputs
  wire one_cmd_ready;
  wire one_a_ready;
  wire one_b_ready;
  wire one_c_ready;
  wire one_r_valid;
  wire [511:0] one_r_data;
  wire [80:0] one_r_user;
  wire one_r_last;
  wire one_pready;

  // Copy 2 outputs
  wire two_cmd_ready;
  wire two_a_ready;
  wire two_b_ready;
  wire two_c_ready;
  wire two_r_valid;
  wire [511:0] two_r_data;
  wire [80:0] two_r_user;
  wire two_r_last;

  // One command, then none
  reg fv_cmd_taken;
  wire cmd_valid = fv_cmd_valid & ~fv_cmd_taken;

  always @(posedge clk) begin
    if (fv_first) fv_cmd_taken <= 1'b0;
    else if (cmd_valid && one_cmd_ready) fv_cmd_taken <= 1'b1;
  end

  // Operand beats counted on copy 1, each packet framed by its beat count
  // and tagged with the command's tag
  reg [2:0] fv_a_beat;
  reg [2:0] fv_b_beat;
  reg [2:0] fv_c_beat;

  wire a_last = fv_a_beat == fv_rep;
  wire b_last = fv_b_beat == 3'd7;
  wire c_last = fv_c_beat == fv_rep;

  always @(posedge clk) begin
    if (fv_first) begin
      fv_a_beat <= 3'd0;
      fv_b_beat <= 3'd0;
      fv_c_beat <= 3'd0;
    end else begin
      if (fv_a_valid && one_a_ready) fv_a_beat <= a_last ? 3'd0 : fv_a_beat + 3'd1;
      if (fv_b_valid && one_b_ready) fv_b_beat <= b_last ? 3'd0 : fv_b_beat + 3'd1;
      if (fv_c_valid && one_c_ready) fv_c_beat <= c_last ? 3'd0 : fv_c_beat + 3'd1;
    end
  end

  // Copy 2 reads A and C rows through the row exchange
  function [2:0] fv_row_map;
    input [2:0] row;
    begin
      if (MODE == MODE_ROW && row == fv_row1) fv_row_map = fv_row2;
      else if (MODE == MODE_ROW && row == fv_row2) fv_row_map = fv_row1;
      else fv_row_map = row;
    end
  endfunction

  // and B lanes with their scales through the lane exchange
  function [3:0] fv_lane_map;
    input [3:0] lane;
    begin
      if (MODE == MODE_COLUMN && lane == fv_lane1) fv_lane_map = fv_lane2;
      else if (MODE == MODE_COLUMN && lane == fv_lane2) fv_lane_map = fv_lane1;
      else fv_lane_map = lane;
    end
  endfunction

  // Operand bits outside the reduced array are zero, B beats past the last
  // stage as well. Inside it only bit 0 of every byte is free, which names
  // every byte of every lane and row apart while keeping the solver's work
  // small.
  localparam [A_USED-1:0] A_FREE = {(A_USED / 8) {8'h01}};
  localparam [B_USED-1:0] B_FREE = {(B_USED / 8) {8'h01}};
  localparam [C_USED-1:0] C_FREE = {(C_USED / 8) {8'h01}};

  wire [A_W-1:0] one_a_data = {{(A_W - A_USED) {1'b0}}, fv_a[fv_a_beat*A_USED+:A_USED] & A_FREE};
  wire [A_W-1:0] two_a_data = {
    {(A_W - A_USED) {1'b0}}, fv_a[fv_row_map(fv_a_beat)*A_USED+:A_USED] & A_FREE
  };

  // B beats in the layout of the command. Lane l of stage s is beat s at bits
  // 32l+31:32l, or with bt beat l/2 at bits 256(l%2)+32s+31:256(l%2)+32s. The
  // scales of lane l are always beat l/2 at bits 16(l%2)+15:16(l%2) of TUSER.
  function [B_W-1:0] fv_b_beat_data;
    input copy_two;
    input [2:0] beat;
    integer stage;
    integer lane;
    integer from;
    begin
      fv_b_beat_data = {B_W{1'b0}};
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          from = copy_two ? fv_lane_map(lane) : lane;
          if (!fv_bt && beat == stage) begin
            fv_b_beat_data[lane*LANE_W+:LANE_W] = fv_b[stage*B_USED+from*LANE_W+:LANE_W] &
                B_FREE[0+:LANE_W];
          end else if (fv_bt && beat == lane / 2) begin
            fv_b_beat_data[(lane%2)*(B_W/2)+stage*LANE_W+:LANE_W] =
                fv_b[stage*B_USED+from*LANE_W+:LANE_W] & B_FREE[0+:LANE_W];
          end
        end
      end
    end
  endfunction

  function [ERM_B_USER_W-1:0] fv_b_beat_scales;
    input copy_two;
    input [2:0] beat;
    integer lane;
    integer from;
    begin
      fv_b_beat_scales = {ERM_B_USER_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        from = copy_two ? fv_lane_map(lane) : lane;
        if (beat == lane / 2) fv_b_beat_scales[(lane%2)*16+:16] = fv_bs[from*16+:16];
      end
    end
  endfunction

  wire [B_W-1:0] one_b_data = fv_b_beat_data(1'b0, fv_b_beat);
  wire [B_W-1:0] two_b_data = fv_b_beat_data(1'b1, fv_b_beat);
  wire [ERM_B_USER_W-1:0] one_b_user = fv_b_beat_scales(1'b0, fv_b_beat);
  wire [ERM_B_USER_W-1:0] two_b_user = fv_b_beat_scales(1'b1, fv_b_beat);
  wire [ERM_A_USER_W-1:0] one_a_user = fv_as[fv_a_beat*16+:16];
  wire [ERM_A_USER_W-1:0] two_a_user = fv_as[fv_row_map(fv_a_beat)*16+:16];

  wire [C_W-1:0] one_c_data = {{(C_W - C_USED) {1'b0}}, fv_c[fv_c_beat*C_USED+:C_USED] & C_FREE};
  wire [C_W-1:0] two_c_row = {
    {(C_W - C_USED) {1'b0}}, fv_c[fv_row_map(fv_c_beat)*C_USED+:C_USED] & C_FREE
  };

  // and C lanes through the lane exchange
  wire [C_W-1:0] c_swapped;

  sym_lane_swap #(
      .WIDTH (C_W),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_c_swap (
      .swap_in   (one_c_data),
      .swap_lane1(fv_lane1),
      .swap_lane2(fv_lane2),
      .swap_out  (c_swapped)
  );

  wire [C_W-1:0] two_c_data = (MODE == MODE_COLUMN) ? c_swapped : two_c_row;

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
      .s_cmd_data (fv_cmd),
      .s_a_tvalid (fv_a_valid),
      .s_a_tready (one_a_ready),
      .s_a_tdata  (one_a_data),
      .s_a_tuser  (one_a_user),
      .s_a_tlast  (a_last),
      .s_a_tid    (fv_tag),
      .s_b_tvalid (fv_b_valid),
      .s_b_tready (one_b_ready),
      .s_b_tdata  (one_b_data),
      .s_b_tuser  (one_b_user),
      .s_b_tlast  (b_last),
      .s_b_tid    (fv_tag),
      .s_c_tvalid (fv_c_valid),
      .s_c_tready (one_c_ready),
      .s_c_tdata  (one_c_data),
      .s_c_tlast  (c_last),
      .s_c_tid    (fv_tag),
      .m_r_tvalid (one_r_valid),
      .m_r_tready (fv_r_ready),
      .m_r_tdata  (one_r_data),
      .m_r_tuser  (one_r_user),
      .m_r_tlast  (one_r_last),
      .psel       (fv_psel),
      .penable    (fv_penable),
      .pwrite     (fv_pwrite),
      .paddr      (fv_paddr),
      .pwdata     (fv_pwdata),
      .pstrb      (fv_pstrb),
      .pprot      (fv_pprot),
      .prdata     (),
      .pready     (one_pready),
      .pslverr    (),
      .irq        ()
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
      .s_cmd_data (fv_cmd),
      .s_a_tvalid (fv_a_valid),
      .s_a_tready (two_a_ready),
      .s_a_tdata  (two_a_data),
      .s_a_tuser  (two_a_user),
      .s_a_tlast  (a_last),
      .s_a_tid    (fv_tag),
      .s_b_tvalid (fv_b_valid),
      .s_b_tready (two_b_ready),
      .s_b_tdata  (two_b_data),
      .s_b_tuser  (two_b_user),
      .s_b_tlast  (b_last),
      .s_b_tid    (fv_tag),
      .s_c_tvalid (fv_c_valid),
      .s_c_tready (two_c_ready),
      .s_c_tdata  (two_c_data),
      .s_c_tlast  (c_last),
      .s_c_tid    (fv_tag),
      .m_r_tvalid (two_r_valid),
      .m_r_tready (fv_r_ready),
      .m_r_tdata  (two_r_data),
      .m_r_tuser  (two_r_user),
      .m_r_tlast  (two_r_last),
      .psel       (fv_psel),
      .penable    (fv_penable),
      .pwrite     (fv_pwrite),
      .paddr      (fv_paddr),
      .pwdata     (fv_pwdata),
      .pstrb      (fv_pstrb),
      .pprot      (fv_pprot),
      .prdata     (),
      .pready     (),
      .pslverr    (),
      .irq        ()
  );

  sym_check #(
      .MODE  (MODE),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_lane1    (fv_lane1),
      .sym_lane2    (fv_lane2),
      .sym_row1     (fv_row1),
      .sym_row2     (fv_row2),
      .one_cmd_ready(one_cmd_ready),
      .two_cmd_ready(two_cmd_ready),
      .one_op_ready ({one_c_ready, one_b_ready, one_a_ready}),
      .two_op_ready ({two_c_ready, two_b_ready, two_a_ready}),
      .r_tready     (fv_r_ready),
      .one_r_tvalid (one_r_valid),
      .one_r_tdata  (one_r_data),
      .one_r_tuser  (one_r_user),
      .one_r_tlast  (one_r_last),
      .two_r_tvalid (two_r_valid),
      .two_r_tdata  (two_r_data),
      .two_r_tuser  (two_r_user),
      .two_r_tlast  (two_r_last)
  );

  // Last result beat of the instruction
  wire r_last_take = one_r_valid && fv_r_ready && one_r_last;
  wire c_zero = fv_cmd[ERM_CMD_CZERO_BIT];
  wire [3:0] fv_fmt = fv_cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W];
  wire fv_mx = fv_cmd[ERM_CMD_MX_BIT];
  wire fmt_legal = fv_fmt <= ERM_FMT_E2M3 || fv_fmt == ERM_FMT_E3M2;
  wire mx_legal = !fv_mx || (fv_fmt != ERM_FMT_BF16 && fv_fmt != ERM_FMT_FP16 &&
      fv_fmt != ERM_FMT_INT4);
  wire legal = (fv_cmd & ERM_CMD_RSVD_MASK_LP) == 64'd0 && fmt_legal && mx_legal;
  wire poison = one_r_user[ERM_RU_POISON_BIT];

  // Write to CTRL seen
  reg fv_ctrl_written;

  always @(posedge clk) begin
    if (fv_first) fv_ctrl_written <= 1'b0;
    else if (fv_psel && fv_penable && fv_pwrite && one_pready && fv_paddr == ERM_REG_CTRL)
      fv_ctrl_written <= 1'b1;
  end

  always @(posedge clk) begin
    if (!fv_first) begin
      cover (r_last_take);
      cover (r_last_take && legal && !poison && !c_zero && fv_rep == ROWS - 1);
      cover (r_last_take && fv_ctrl_written);
      cover (r_last_take && legal && !poison && fv_cmd[ERM_CMD_FMT_LSB+:ERM_CMD_FMT_W] == ERM_FMT_INT4 &&
             fv_cmd[ERM_CMD_SEED_LSB+:ERM_CMD_SEED_W] != 16'd0);
      cover (r_last_take && legal && !poison && !c_zero && fv_bt);
      cover (r_last_take && legal && !poison && !c_zero && fv_mx);
      if (MODE == MODE_COLUMN) begin
        cover (r_last_take && legal && !poison && !c_zero && fv_lane1 != fv_lane2 &&
               one_r_data[2*LANE_W-1:0] != two_r_data[2*LANE_W-1:0]);
      end else begin
        cover (r_last_take && legal && !poison && !c_zero && fv_row1 != fv_row2 &&
               fv_row2 == fv_rep && one_r_data != two_r_data);
      end
    end
  end

endmodule

// Two copies of the block against each other: copy 2 was given the operands
// of copy 1 with two lane columns (MODE 0) or two rows (MODE 1) exchanged
module sym_check #(
    parameter integer MODE   = 0,
    parameter integer LANES  = 2,
    parameter integer LANE_W = 32
) (
    input wire clk,
    input wire rst_n,

    // Exchanged lanes, or rows of the instruction now draining
    input wire [3:0] sym_lane1,
    input wire [3:0] sym_lane2,
    input wire [2:0] sym_row1,
    input wire [2:0] sym_row2,

    // Ready outputs of both copies
    input wire       one_cmd_ready,
    input wire       two_cmd_ready,
    input wire [2:0] one_op_ready,
    input wire [2:0] two_op_ready,

    // Result ports, one shared TREADY
    input wire         r_tready,
    input wire         one_r_tvalid,
    input wire [511:0] one_r_tdata,
    input wire [ 80:0] one_r_tuser,
    input wire         one_r_tlast,
    input wire         two_r_tvalid,
    input wire [511:0] two_r_tdata,
    input wire [ 80:0] two_r_tuser,
    input wire         two_r_tlast
);

  `include "erm_dpas_defs.vh"

  localparam integer MODE_COLUMN = 0;
  localparam integer MODE_ROW = 1;
  localparam integer DATA_W = LANES * LANE_W;
  localparam integer FLAGS_LSB = ERM_RU_FLAGS_LSB;

  // The ports know the 81-bit TUSER layout, so another one stops the build
  generate
    if (ERM_RUSER_W != 81 || ERM_RU_DPAR_LSB + ERM_R_W / 8 != ERM_RUSER_W) begin : g_ruser_check
      $error("sym_check: TUSER layout not handled");
    end
  endgenerate

  // Result fields
  wire [ERM_FLAG_W-1:0] one_flags = one_r_tuser[FLAGS_LSB+:ERM_FLAG_W];
  wire [ERM_FLAG_W-1:0] two_flags = two_r_tuser[FLAGS_LSB+:ERM_FLAG_W];
  wire [ERM_RU_META_W-1:0] flag_mask = {{(ERM_RU_META_W - FLAGS_LSB - ERM_FLAG_W) {1'b1}},
      {ERM_FLAG_W{1'b0}}, {FLAGS_LSB{1'b1}}};
  wire [ERM_RU_META_W-1:0] one_meta = one_r_tuser[ERM_RU_META_W-1:0];
  wire [ERM_RU_META_W-1:0] two_meta = two_r_tuser[ERM_RU_META_W-1:0];
  wire r_take = one_r_tvalid & r_tready;

  // Checks start in the first cycle after reset
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  wire live = rst_n & live_q;

  // Control in lockstep
  assert property (@(posedge clk) !live || one_cmd_ready == two_cmd_ready);
  assert property (@(posedge clk) !live || one_op_ready == two_op_ready);
  assert property (@(posedge clk) !live || one_r_tvalid == two_r_tvalid);
  assert property (@(posedge clk) !live || !one_r_tvalid ||
                   (one_r_tlast == two_r_tlast &&
                    (one_meta & flag_mask) == (two_meta & flag_mask)));

  // Each copy's beat parity matches its own data and metadata, so the parity
  // bits follow the exchange of the data
  wire [ERM_R_W/8-1:0] one_dpar;
  wire [ERM_R_W/8-1:0] two_dpar;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < ERM_R_W / 8; byte_index = byte_index + 1) begin : g_dpar
      assign one_dpar[byte_index] = ^one_r_tdata[8*byte_index+:8];
      assign two_dpar[byte_index] = ^two_r_tdata[8*byte_index+:8];
    end
  endgenerate

  assert property (@(posedge clk) !live || !one_r_tvalid ||
                   (one_r_tuser[ERM_RU_DPAR_LSB+:ERM_R_W/8] == one_dpar &&
                    two_r_tuser[ERM_RU_DPAR_LSB+:ERM_R_W/8] == two_dpar &&
                    one_r_tuser[ERM_RU_UPAR_BIT] == ^{one_meta, one_r_tlast} &&
                    two_r_tuser[ERM_RU_UPAR_BIT] == ^{two_meta, two_r_tlast}));

  generate
    if (MODE == MODE_COLUMN) begin : g_column
      wire [511:0] one_swapped;

      sym_lane_swap #(
          .WIDTH (512),
          .LANES (LANES),
          .LANE_W(LANE_W)
      ) u_swap (
          .swap_in   (one_r_tdata),
          .swap_lane1(sym_lane1),
          .swap_lane2(sym_lane2),
          .swap_out  (one_swapped)
      );

      // Every beat equal with the lanes exchanged, flags equal
      assert property (@(posedge clk) !live || !one_r_tvalid ||
                       (two_r_tdata == one_swapped && two_flags == one_flags));

    end else begin : g_row
      // Row order of the exchange
      wire [2:0] row_lo = (sym_row1 < sym_row2) ? sym_row1 : sym_row2;
      wire [2:0] row_hi = (sym_row1 < sym_row2) ? sym_row2 : sym_row1;

      // Beat index within the instruction, and what the checks keep of the
      // earlier beats: both beats of the low row, the flags of copy 1 before
      // it, and the flags copy 2 showed from the low row to the high row
      reg [2:0] beat;
      reg [DATA_W-1:0] one_lo_data;
      reg [DATA_W-1:0] two_lo_data;
      reg [ERM_FLAG_W-1:0] one_before_lo;
      reg [ERM_FLAG_W-1:0] two_between;

      wire at_lo = beat == row_lo;
      wire at_hi = beat == row_hi;
      wire between = beat >= row_lo && beat < row_hi;
      wire exchanged = row_lo != row_hi;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat <= 3'd0;
          one_lo_data <= {DATA_W{1'b0}};
          two_lo_data <= {DATA_W{1'b0}};
          one_before_lo <= {ERM_FLAG_W{1'b0}};
          two_between <= {ERM_FLAG_W{1'b0}};
        end else if (r_take) begin
          beat <= one_r_tlast ? 3'd0 : beat + 3'd1;
          if (at_lo) begin
            one_lo_data <= one_r_tdata[DATA_W-1:0];
            two_lo_data <= two_r_tdata[DATA_W-1:0];
          end
          if (beat < row_lo) one_before_lo <= one_flags;
          if (between) two_between <= (at_lo ? {ERM_FLAG_W{1'b0}} : two_between) | two_flags;
        end
      end

      // Rows other than the two pass unchanged, and the two are exchanged
      assert property (@(posedge clk) !live || !one_r_tvalid || (exchanged && (at_lo || at_hi)) ||
                       two_r_tdata == one_r_tdata);
      assert property (@(posedge clk) !live || !one_r_tvalid || !exchanged || !at_hi ||
                       (two_r_tdata[DATA_W-1:0] == one_lo_data &&
                        one_r_tdata[DATA_W-1:0] == two_lo_data &&
                        two_r_tdata[511:DATA_W] == one_r_tdata[511:DATA_W]));

      // Flags of the beats before the low row and from the high row on are
      // ORs over the same set of rows in both copies. In between, copy 2
      // holds at least the flags of the rows before the low row and at most
      // those of copy 1 up to the high row.
      assert property (@(posedge clk) !live || !one_r_tvalid || between ||
                       two_flags == one_flags);
      assert property (@(posedge clk) !live || !one_r_tvalid || !between ||
                       row_lo == 3'd0 || (one_before_lo & ~two_flags) == {ERM_FLAG_W{1'b0}});
      assert property (@(posedge clk) !live || !one_r_tvalid || !exchanged || !at_hi ||
                       (two_between & ~one_flags) == {ERM_FLAG_W{1'b0}});
    end
  endgenerate

endmodule

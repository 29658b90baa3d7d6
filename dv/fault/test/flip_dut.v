// Small design for the flip library self-test

module flip_cell (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       hold,
    input  wire [7:0] cell_in,
    output reg  [7:0] cell_y_m2
);

  reg [7:0] cell_x_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cell_x_m1 <= 8'd0;
    else if (!hold) cell_x_m1 <= cell_in;
  end

  always @(posedge clk) cell_y_m2 <= cell_x_m1;

endmodule

module flip_dut (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        hold,
    input  wire [ 7:0] dut_in,
    input  wire [ 2:0] dut_addr,
    input  wire        dut_write,
    output reg  [31:0] dut_sum_q
);

  localparam LANES = 2;

  reg  [69:0] dut_wide_q;
  reg  [ 3:0] dut_ctl_q  [      1:3];
  reg  [11:0] dut_mem    [      0:7];
  reg  [11:0] dut_rd_q;
  wire [ 7:0] lane_y     [0:LANES-1];
  wire [31:0] dut_out;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      flip_cell u_cell (
          .clk      (clk),
          .rst_n    (rst_n),
          .hold     (hold),
          .cell_in  (dut_in ^ lane[7:0]),
          .cell_y_m2(lane_y[lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    dut_wide_q   <= {dut_in, dut_wide_q[69:8]};
    dut_ctl_q[1] <= dut_in[3:0];
    dut_ctl_q[2] <= dut_ctl_q[1];
    dut_ctl_q[3] <= dut_ctl_q[2];
    if (dut_write) dut_mem[dut_addr] <= {dut_in, dut_in[3:0]};
    dut_rd_q  <= dut_mem[dut_addr];
    dut_sum_q <= dut_out;
  end

  assign dut_out = {lane_y[1], lane_y[0], dut_ctl_q[3], dut_rd_q} ^ dut_wide_q[31:0];

endmodule

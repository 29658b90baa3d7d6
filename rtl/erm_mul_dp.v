// 53 x 53 unsigned radix-8 Booth multiplier in three steps. M0 encodes x and
// registers the digits with y and 3y, M1 selects the 19 rows and compresses
// them to four, and M2 finishes the tree to a carry-save pair. The pair sums
// to x * y modulo 2^106, and M2 also registers the carry out of s + c, so the
// exact product is s + c - wrap * 2^106 without a carry-propagate add later.
module erm_mul_dp (
    input wire clk,
    input wire rst_n,

    // Register enables of the three steps
    input wire mul_en_m0,
    input wire mul_en_m1,
    input wire mul_en_m2,

    // Significands and the triple of y, cycle M0
    input wire [52:0] mul_x_m0,
    input wire [52:0] mul_y_m0,
    input wire [54:0] mul_y3_m0,

    // Carry-save product, cycle P0
    output reg [105:0] mul_s_p0,
    output reg [105:0] mul_c_p0,
    output reg         mul_wrap_p0
);

  localparam integer WIDTH = 53;
  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer ROWS = DIGITS + 1;
  localparam integer PROD_W = 2 * WIDTH;
  localparam integer CUT_ROWS = 4;

  // Datapath only, no reset
  wire mul_rst_unused;
  assign mul_rst_unused = rst_n;

  // M0 digits
  wire [DIGITS-1:0] mul_neg_m0;
  wire [DIGITS-1:0] mul_one_m0;
  wire [DIGITS-1:0] mul_two_m0;
  wire [DIGITS-1:0] mul_three_m0;
  wire [DIGITS-1:0] mul_four_m0;

  erm_booth8_enc #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS)
  ) u_booth8_enc (
      .booth_x    (mul_x_m0),
      .booth_neg  (mul_neg_m0),
      .booth_one  (mul_one_m0),
      .booth_two  (mul_two_m0),
      .booth_three(mul_three_m0),
      .booth_four (mul_four_m0)
  );

  reg [DIGITS-1:0] mul_neg_m1;
  reg [DIGITS-1:0] mul_one_m1;
  reg [DIGITS-1:0] mul_two_m1;
  reg [DIGITS-1:0] mul_three_m1;
  reg [DIGITS-1:0] mul_four_m1;
  reg [ WIDTH-1:0] mul_y_m1;
  reg [ WIDTH+1:0] mul_y3_m1;

  always @(posedge clk) begin
    if (mul_en_m0) begin
      mul_neg_m1   <= mul_neg_m0;
      mul_one_m1   <= mul_one_m0;
      mul_two_m1   <= mul_two_m0;
      mul_three_m1 <= mul_three_m0;
      mul_four_m1  <= mul_four_m0;
      mul_y_m1     <= mul_y_m0;
      mul_y3_m1    <= mul_y3_m0;
    end
  end

  // M1 rows and first compressor levels
  wire [ROWS*PROD_W-1:0] mul_rows_m1;

  erm_booth8_pp #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS),
      .ROWS  (ROWS),
      .ROW_W (PROD_W)
  ) u_booth8_pp (
      .pp_neg  (mul_neg_m1),
      .pp_one  (mul_one_m1),
      .pp_two  (mul_two_m1),
      .pp_three(mul_three_m1),
      .pp_four (mul_four_m1),
      .pp_y    (mul_y_m1),
      .pp_y3   (mul_y3_m1),
      .pp_rows (mul_rows_m1)
  );

  wire [CUT_ROWS*PROD_W-1:0] mul_cut_m1;

  erm_csa_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (ROWS),
      .ROWS_OUT(CUT_ROWS)
  ) u_tree_m1 (
      .csa_rows_in (mul_rows_m1),
      .csa_rows_out(mul_cut_m1)
  );

  reg [CUT_ROWS*PROD_W-1:0] mul_cut_m2;

  always @(posedge clk) begin
    if (mul_en_m1) begin
      mul_cut_m2 <= mul_cut_m1;
    end
  end

  // M2 remaining levels
  wire [2*PROD_W-1:0] mul_pair_m2;

  erm_csa_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (CUT_ROWS),
      .ROWS_OUT(2)
  ) u_tree_m2 (
      .csa_rows_in (mul_cut_m2),
      .csa_rows_out(mul_pair_m2)
  );

  wire [PROD_W-1:0] mul_s_m2 = mul_pair_m2[PROD_W-1:0];
  wire [PROD_W-1:0] mul_c_m2 = mul_pair_m2[2*PROD_W-1:PROD_W];

  // Only the carry out is used, so synthesis keeps the carry tree alone
  wire [  PROD_W:0] mul_total_m2 = {1'b0, mul_s_m2} + {1'b0, mul_c_m2};

  always @(posedge clk) begin
    if (mul_en_m2) begin
      mul_s_p0    <= mul_s_m2;
      mul_c_p0    <= mul_c_m2;
      mul_wrap_p0 <= mul_total_m2[PROD_W];
    end
  end

endmodule

// 53 x 53 unsigned radix-8 Booth multiplier over M0 to M2. M0 encodes x, M1
// builds the 19 rows and compresses them to four, and M2 finishes the tree into
// a carry-save pair and registers the carry out of s + c, so the product is
// s + c - wrap * 2^106 with no carry-propagate add. A residue formed from the
// operands alone is checked against the pair in P0, and parity covers the
// register flips that the residue cannot see.
module erm_mul_dp (
    input wire clk,
    input wire rst_n,

    // Step register enables
    input wire mul_en_m0,
    input wire mul_en_m1,
    input wire mul_en_m2,

    // Significands and triple, M0
    input wire [52:0] mul_x_m0,
    input wire [52:0] mul_y_m0,
    input wire [54:0] mul_y3_m0,

    // Carry-save product, cycle P0
    output reg [105:0] mul_s_p0,
    output reg [105:0] mul_c_p0,
    output reg         mul_wrap_p0,

    // Product residue and checks
    output reg  [1:0] mul_res_p0,
    output wire       mul_res_err_p0,
    output wire       mul_y3_err_m1
);

  `include "erm_mod3.vh"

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
  reg [WIDTH-1:0] mul_y_m1;
  reg [WIDTH+1:0] mul_y3_m1;
  reg mul_par_m1;

  wire mul_par_m0 = ^{mul_neg_m0, mul_one_m0, mul_two_m0, mul_three_m0, mul_four_m0, mul_y_m0};

  always @(posedge clk) begin
    if (mul_en_m0) begin
      mul_neg_m1   <= mul_neg_m0;
      mul_one_m1   <= mul_one_m0;
      mul_two_m1   <= mul_two_m0;
      mul_three_m1 <= mul_three_m0;
      mul_four_m1  <= mul_four_m0;
      mul_y_m1     <= mul_y_m0;
      mul_y3_m1    <= mul_y3_m0;
      mul_par_m1   <= mul_par_m0;
    end
  end

  // M1 digit and multiplicand parity. The residue alone misses a flip here
  // whenever the other operand is a multiple of 3.
  wire mul_reg_err_m1 = mul_par_m1 ^ (^{mul_neg_m1, mul_one_m1, mul_two_m1, mul_three_m1,
      mul_four_m1, mul_y_m1});

  // M1 triple check
  wire [1:0] mul_y3_res_m1;

  erm_mod3 #(
      .WIDTH(WIDTH + 2)
  ) u_y3_mod3 (
      .mod3_in (mul_y3_m1),
      .mod3_out(mul_y3_res_m1)
  );

  assign mul_y3_err_m1 = mul_y3_res_m1 != 2'd0;

  // M1 rows and first levels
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
  reg                       mul_cut_par_m2;
  reg                       mul_reg_err_m2;

  always @(posedge clk) begin
    if (mul_en_m1) begin
      mul_cut_m2     <= mul_cut_m1;
      mul_cut_par_m2 <= ^mul_cut_m1;
      mul_reg_err_m2 <= mul_reg_err_m1;
    end
  end

  // M2 row parity. A flip that carries past bit 105 also flips the wrap, and
  // the residue misses it for even bit positions.
  wire mul_cut_err_m2 = mul_cut_par_m2 ^ (^mul_cut_m2);
  reg mul_reg_err_p0;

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
      mul_reg_err_p0 <= mul_reg_err_m2 | mul_cut_err_m2;
    end
  end

  // Product residue from the operands, kept apart from the digits and the triple
  wire [1:0] mul_x_res_m0;
  wire [1:0] mul_y_res_m0;

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_x_mod3 (
      .mod3_in (mul_x_m0),
      .mod3_out(mul_x_res_m0)
  );

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_y_mod3 (
      .mod3_in (mul_y_m0),
      .mod3_out(mul_y_res_m0)
  );

  wire [1:0] mul_res_m0 = erm_mod3_mul(mul_x_res_m0, mul_y_res_m0);
  reg  [1:0] mul_res_m1;
  reg  [1:0] mul_res_m2;

  always @(posedge clk) begin
    if (mul_en_m0) begin
      mul_res_m1 <= mul_res_m0;
    end
  end

  always @(posedge clk) begin
    if (mul_en_m1) begin
      mul_res_m2 <= mul_res_m1;
    end
  end

  always @(posedge clk) begin
    if (mul_en_m2) begin
      mul_res_p0 <= mul_res_m2;
    end
  end

  // P0 check. The pair is taken as one 212-bit word because 2^106 mod 3 is 1,
  // which also makes the wrap weigh 1.
  wire [1:0] mul_pair_res_p0;

  erm_mod3 #(
      .WIDTH(2 * PROD_W)
  ) u_pair_mod3 (
      .mod3_in ({mul_c_p0, mul_s_p0}),
      .mod3_out(mul_pair_res_p0)
  );

  wire [1:0] mul_sum_res_p0 = erm_mod3_sub(mul_pair_res_p0, {1'b0, mul_wrap_p0});

  assign mul_res_err_p0 = (mul_sum_res_p0 != mul_res_p0) | mul_reg_err_p0;

endmodule

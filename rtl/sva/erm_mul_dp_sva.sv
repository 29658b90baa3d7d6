// Bound checker of the DP multiplier

// The checker samples rst_n for disable iff and resets its own load flags
// asynchronously with it.
// verilator lint_off SYNCASYNCNET
module erm_mul_dp_sva (
    input wire clk,
    input wire rst_n,

    input wire         mul_en_m0,
    input wire         mul_en_m1,
    input wire         mul_en_m2,
    input wire [ 52:0] mul_x_m0,
    input wire [ 52:0] mul_y_m0,
    input wire [ 54:0] mul_y3_m0,
    input wire [105:0] mul_s_p0,
    input wire [105:0] mul_c_p0,
    input wire         mul_wrap_p0,
    input wire [  1:0] mul_res_p0,
    input wire         mul_res_err_p0,
    input wire         mul_y3_err_m1,

    // Internal steps
    input wire [ 17:0] mul_neg_m0,
    input wire [ 17:0] mul_one_m0,
    input wire [ 17:0] mul_two_m0,
    input wire [ 17:0] mul_three_m0,
    input wire [ 17:0] mul_four_m0,
    input wire [ 17:0] mul_neg_m1,
    input wire [ 17:0] mul_one_m1,
    input wire [ 17:0] mul_two_m1,
    input wire [ 17:0] mul_three_m1,
    input wire [ 17:0] mul_four_m1,
    input wire [ 52:0] mul_y_m1,
    input wire [2013:0] mul_rows_m1,
    input wire [423:0] mul_cut_m1,
    input wire [423:0] mul_cut_m2,
    input wire [211:0] mul_pair_m2,
    input wire [  1:0] mul_pair_res_p0
);

  localparam integer WIDTH = 53;
  localparam integer PROD_W = 2 * WIDTH;
  localparam integer WIDE_W = PROD_W + 2;
  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer ROWS = DIGITS + 1;
  localparam integer CUT_ROWS = 4;

  // Plain product and bitwise residue, kept apart from the Booth rows and erm_mod3
  function automatic [WIDE_W-1:0] sva_product;
    input [WIDTH-1:0] x;
    input [WIDTH-1:0] y;
    begin
      sva_product = {{(WIDE_W - WIDTH) {1'b0}}, x} * {{(WIDE_W - WIDTH) {1'b0}}, y};
    end
  endfunction

  function automatic [1:0] sva_residue;
    input [WIDE_W-1:0] value;
    integer index;
    reg [2:0] sum;
    begin
      sum = 3'd0;
      for (index = 0; index < WIDE_W; index = index + 1) begin
        if (value[index]) sum = sum + (index[0] ? 3'd2 : 3'd1);
        if (sum >= 3'd3) sum = sum - 3'd3;
      end
      sva_residue = sum[1:0];
    end
  endfunction

  // Value of the radix-8 digits modulo 2^WIDE_W
  function automatic [WIDE_W-1:0] sva_digits;
    input [DIGITS-1:0] neg;
    input [DIGITS-1:0] one;
    input [DIGITS-1:0] two;
    input [DIGITS-1:0] three;
    input [DIGITS-1:0] four;
    integer index;
    reg [WIDE_W-1:0] digit;
    begin
      sva_digits = {WIDE_W{1'b0}};
      for (index = 0; index < DIGITS; index = index + 1) begin
        digit = WIDE_W'(one[index]) + 2 * WIDE_W'(two[index]) + 3 * WIDE_W'(three[index])
            + 4 * WIDE_W'(four[index]);
        if (neg[index]) digit = -digit;
        sva_digits = sva_digits + (digit << (3 * index));
      end
    end
  endfunction

  // Digits with more than one magnitude select
  function automatic [DIGITS-1:0] sva_multi;
    input [DIGITS-1:0] one;
    input [DIGITS-1:0] two;
    input [DIGITS-1:0] three;
    input [DIGITS-1:0] four;
    begin
      sva_multi = (one & two) | (one & three) | (one & four) | (two & three) | (two & four)
          | (three & four);
    end
  endfunction

  // Row sums modulo 2^PROD_W
  function automatic [PROD_W-1:0] sva_row_sum;
    input [ROWS*PROD_W-1:0] rows;
    input integer count;
    integer index;
    begin
      sva_row_sum = {PROD_W{1'b0}};
      for (index = 0; index < count; index = index + 1) begin
        sva_row_sum = sva_row_sum + rows[index*PROD_W+:PROD_W];
      end
    end
  endfunction

  function automatic [1:0] sva_pair_residue;
    input [2*PROD_W-1:0] value;
    integer index;
    reg [2:0] sum;
    begin
      sum = 3'd0;
      for (index = 0; index < 2 * PROD_W; index = index + 1) begin
        if (value[index]) sum = sum + (index[0] ? 3'd2 : 3'd1);
        if (sum >= 3'd3) sum = sum - 3'd3;
      end
      sva_pair_residue = sum[1:0];
    end
  endfunction

  wire [PROD_W-1:0] sva_rows_sum_m1 = sva_row_sum(mul_rows_m1, ROWS);
  wire [PROD_W-1:0] sva_cut_sum_m1 = sva_row_sum(
      {{((ROWS - CUT_ROWS) * PROD_W) {1'b0}}, mul_cut_m1}, CUT_ROWS
  );
  wire [PROD_W-1:0] sva_cut_sum_m2 = sva_row_sum(
      {{((ROWS - CUT_ROWS) * PROD_W) {1'b0}}, mul_cut_m2}, CUT_ROWS
  );
  wire [PROD_W-1:0] sva_pair_sum_m2 = mul_pair_m2[PROD_W-1:0] + mul_pair_m2[2*PROD_W-1:PROD_W];
  wire [WIDE_W-1:0] sva_x_m1 = sva_digits(
      mul_neg_m1, mul_one_m1, mul_two_m1, mul_three_m1, mul_four_m1
  );
  wire [WIDE_W-1:0] sva_rows_expect_m1 = sva_x_m1 * {{(WIDE_W - WIDTH) {1'b0}}, mul_y_m1};
  wire [PROD_W:0] sva_total_p0 = {1'b0, mul_s_p0} + {1'b0, mul_c_p0};

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Expected product through the steps
  reg [WIDE_W-1:0] sva_prod_m1;
  reg [WIDE_W-1:0] sva_prod_m2;
  reg [WIDE_W-1:0] sva_prod_p0;
  reg              sva_valid_m1;
  reg              sva_valid_m2;
  reg              sva_valid_p0;
  reg              sva_triple_m1;
  reg [PROD_W-1:0] sva_s_last;
  reg [PROD_W-1:0] sva_c_last;
  reg              sva_wrap_last;
  reg [       1:0] sva_res_last;

  // Steps loaded since reset. The reset is asynchronous, because a pulse
  // between two clock edges must clear them too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_valid_m1  <= 1'b0;
      sva_valid_m2  <= 1'b0;
      sva_valid_p0  <= 1'b0;
      sva_triple_m1 <= 1'b0;
    end else begin
      if (mul_en_m0) begin
        sva_valid_m1  <= 1'b1;
        sva_triple_m1 <= {2'b00, mul_y_m0} * 3 == mul_y3_m0;
      end
      if (mul_en_m1) sva_valid_m2 <= sva_valid_m1;
      if (mul_en_m2) sva_valid_p0 <= sva_valid_m2;
    end
  end

  always @(posedge clk) begin
    if (mul_en_m0) sva_prod_m1 <= sva_product(mul_x_m0, mul_y_m0);
    if (mul_en_m1) sva_prod_m2 <= sva_prod_m1;
    if (mul_en_m2) sva_prod_p0 <= sva_prod_m2;
    sva_s_last    <= mul_s_p0;
    sva_c_last    <= mul_c_p0;
    sva_wrap_last <= mul_wrap_p0;
    sva_res_last  <= mul_res_p0;
  end

  wire [WIDE_W-1:0] sva_pair_p0 = {2'b00, mul_s_p0} + {2'b00, mul_c_p0}
      - {1'b0, mul_wrap_p0, {PROD_W{1'b0}}};

  // Operand triple, which the row proofs take as given
  a_y3_triple :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_en_m0 |-> mul_y3_m0 == {2'b00, mul_y_m0} + {1'b0, mul_y_m0, 1'b0});

  // Digit encoding in M0
  a_digits_m0 :
  assert property (@(posedge clk) disable iff (!rst_n) mul_en_m0 |-> sva_digits(
      mul_neg_m0, mul_one_m0, mul_two_m0, mul_three_m0, mul_four_m0
  ) == {{(WIDE_W - WIDTH) {1'b0}}, mul_x_m0} && sva_multi(
      mul_one_m0, mul_two_m0, mul_three_m0, mul_four_m0
  ) == '0 && !mul_neg_m0[DIGITS-1]);

  // M1 digits one select each, which the row proofs take as given
  a_digits_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m1 |-> sva_multi(mul_one_m1, mul_two_m1, mul_three_m1, mul_four_m1) == '0);

  // Row and tree sums
  a_rows_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m1 && sva_triple_m1 |-> sva_rows_sum_m1 == sva_rows_expect_m1[PROD_W-1:0]);

  a_cut_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m1 |-> sva_cut_sum_m1 == sva_rows_sum_m1);

  a_pair_m2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m2 |-> sva_pair_sum_m2 == sva_cut_sum_m2);

  // Wrap and pair residue
  a_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_p0 |-> mul_wrap_p0 == sva_total_p0[PROD_W]);

  a_pair_res :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_p0 |-> mul_pair_res_p0 == sva_pair_residue({mul_c_p0, mul_s_p0}));

  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mul_en_m0, mul_en_m1, mul_en_m2}
  ));

  a_product :
  assert property (@(posedge clk) disable iff (!rst_n) sva_valid_p0 |-> sva_pair_p0 == sva_prod_p0);

  a_residue :
  assert property (@(posedge clk) disable iff (!rst_n) sva_valid_p0 |-> mul_res_p0 == sva_residue(
      sva_prod_p0
  ));

  a_res_silent :
  assert property (@(posedge clk) disable iff (!rst_n) sva_valid_p0 |-> !mul_res_err_p0);

  a_y3_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m1 && sva_triple_m1 |-> !mul_y3_err_m1);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) sva_valid_p0 |-> !$isunknown(
      {mul_s_p0, mul_c_p0, mul_wrap_p0, mul_res_p0, mul_res_err_p0}
  ));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mul_en_m2 |=> (warm >= 1 |-> mul_s_p0 == sva_s_last && mul_c_p0 == sva_c_last
          && mul_wrap_p0 == sva_wrap_last && mul_res_p0 == sva_res_last));

  // Interesting cases. A 3y row and a negative zero digit show that the
  // select and triple rules leave the rows their full range.
  c_three_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      sva_valid_m1 && sva_triple_m1 && mul_three_m1 != '0 && mul_neg_m1 != '0);

  c_negative_zero :
  cover property (@(posedge clk) disable iff (!rst_n) sva_valid_m1 && (mul_neg_m1 & ~(
      mul_one_m1 | mul_two_m1 | mul_three_m1 | mul_four_m1)) != '0);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      mul_en_m0 ##1 mul_en_m0 && mul_en_m1 ##1 mul_en_m1 && mul_en_m2 ##1 mul_en_m2 && warm >= 3);

  c_held_m1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      mul_en_m0 ##1 !mul_en_m1 && !mul_en_m0 ##1 mul_en_m1 && warm >= 2);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) sva_valid_p0 && mul_wrap_p0);

  c_residue_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      sva_valid_p0 && mul_res_p0 == 2'd0 && sva_prod_p0 != 0);

endmodule

bind erm_mul_dp erm_mul_dp_sva u_mul_dp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .mul_en_m0     (mul_en_m0),
    .mul_en_m1     (mul_en_m1),
    .mul_en_m2     (mul_en_m2),
    .mul_x_m0      (mul_x_m0),
    .mul_y_m0      (mul_y_m0),
    .mul_y3_m0     (mul_y3_m0),
    .mul_s_p0      (mul_s_p0),
    .mul_c_p0      (mul_c_p0),
    .mul_wrap_p0   (mul_wrap_p0),
    .mul_res_p0    (mul_res_p0),
    .mul_res_err_p0(mul_res_err_p0),
    .mul_y3_err_m1 (mul_y3_err_m1),
    .mul_neg_m0    (mul_neg_m0),
    .mul_one_m0    (mul_one_m0),
    .mul_two_m0    (mul_two_m0),
    .mul_three_m0  (mul_three_m0),
    .mul_four_m0   (mul_four_m0),
    .mul_neg_m1    (mul_neg_m1),
    .mul_one_m1    (mul_one_m1),
    .mul_two_m1    (mul_two_m1),
    .mul_three_m1  (mul_three_m1),
    .mul_four_m1   (mul_four_m1),
    .mul_y_m1      (mul_y_m1),
    .mul_rows_m1   (mul_rows_m1),
    .mul_cut_m1    (mul_cut_m1),
    .mul_cut_m2    (mul_cut_m2),
    .mul_pair_m2   (mul_pair_m2),
    .mul_pair_res_p0(mul_pair_res_p0)
);

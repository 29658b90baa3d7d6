// Booth digits, rows and both compressor steps of the DP multiplier at a
// reduced width give the carry-save pair of x * y, its carry out and a silent
// residue check. The glue of erm_mul_dp is repeated here without its registers,
// because the multiplier's width is fixed.
module fv_pair_dp #(
    parameter integer WIDTH = 9,
    parameter integer CHECK_RESIDUE = 1
) (
    input wire [WIDTH-1:0] fv_x,
    input wire [WIDTH-1:0] fv_y
);

  `include "erm_mod3.vh"

  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer ROWS = DIGITS + 1;
  localparam integer PROD_W = 2 * WIDTH;
  localparam integer CUT_ROWS = 4;

  // Digits
  wire [DIGITS-1:0] fv_neg;
  wire [DIGITS-1:0] fv_one;
  wire [DIGITS-1:0] fv_two;
  wire [DIGITS-1:0] fv_three;
  wire [DIGITS-1:0] fv_four;

  erm_booth8_enc #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS)
  ) u_enc (
      .booth_x    (fv_x),
      .booth_neg  (fv_neg),
      .booth_one  (fv_one),
      .booth_two  (fv_two),
      .booth_three(fv_three),
      .booth_four (fv_four)
  );

  // Rows, with the triple formed as erm_fma_dp_triple does
  wire [WIDTH+1:0] fv_y3 = {2'b00, fv_y} + {1'b0, fv_y, 1'b0};
  wire [ROWS*PROD_W-1:0] fv_rows;

  erm_booth8_pp #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS),
      .ROWS  (ROWS),
      .ROW_W (PROD_W)
  ) u_pp (
      .pp_neg  (fv_neg),
      .pp_one  (fv_one),
      .pp_two  (fv_two),
      .pp_three(fv_three),
      .pp_four (fv_four),
      .pp_y    (fv_y),
      .pp_y3   (fv_y3),
      .pp_rows (fv_rows)
  );

  // M1 and M2 compressor steps
  wire [CUT_ROWS*PROD_W-1:0] fv_cut;
  wire [2*PROD_W-1:0] fv_pair;

  erm_csa_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (ROWS),
      .ROWS_OUT(CUT_ROWS)
  ) u_tree_m1 (
      .csa_rows_in (fv_rows),
      .csa_rows_out(fv_cut)
  );

  erm_csa_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (CUT_ROWS),
      .ROWS_OUT(2)
  ) u_tree_m2 (
      .csa_rows_in (fv_cut),
      .csa_rows_out(fv_pair)
  );

  wire [PROD_W-1:0] fv_s = fv_pair[PROD_W-1:0];
  wire [PROD_W-1:0] fv_c = fv_pair[2*PROD_W-1:PROD_W];
  wire [PROD_W:0] fv_total = {1'b0, fv_s} + {1'b0, fv_c};
  wire fv_wrap = fv_total[PROD_W];

  // Reference product
  wire [PROD_W-1:0] fv_product = {{WIDTH{1'b0}}, fv_x} * {{WIDTH{1'b0}}, fv_y};

  always @* begin
    assert (fv_total[PROD_W-1:0] == fv_product);
  end

  // Residue check as in P0, against a bitwise residue of the product
  wire [1:0] fv_x_res;
  wire [1:0] fv_y_res;
  wire [1:0] fv_y3_res;
  wire [1:0] fv_pair_res;

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_x_mod3 (
      .mod3_in (fv_x),
      .mod3_out(fv_x_res)
  );

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_y_mod3 (
      .mod3_in (fv_y),
      .mod3_out(fv_y_res)
  );

  erm_mod3 #(
      .WIDTH(WIDTH + 2)
  ) u_y3_mod3 (
      .mod3_in (fv_y3),
      .mod3_out(fv_y3_res)
  );

  erm_mod3 #(
      .WIDTH(2 * PROD_W)
  ) u_pair_mod3 (
      .mod3_in ({fv_c, fv_s}),
      .mod3_out(fv_pair_res)
  );

  function automatic [1:0] fv_mod3;
    input [PROD_W-1:0] value;
    reg [2:0] remainder;
    integer index;
    begin
      remainder = 3'd0;
      for (index = PROD_W - 1; index >= 0; index = index - 1) begin
        remainder = {remainder[1:0], 1'b0} + {2'd0, value[index]};
        if (remainder >= 3'd3) remainder = remainder - 3'd3;
      end
      fv_mod3 = remainder[1:0];
    end
  endfunction

  wire [1:0] fv_res = erm_mod3_mul(fv_x_res, fv_y_res);
  wire [1:0] fv_sum_res = erm_mod3_sub(fv_pair_res, {1'b0, fv_wrap});

  always @* begin
    assert (fv_y3_res == 2'd0);
    if (CHECK_RESIDUE != 0) begin
      assert (fv_res == fv_mod3(fv_product));
      assert (fv_sum_res == fv_res);
    end
  end

  // Carry out of the pair, the largest product, a residue of zero, and a
  // negative digit
  always @* begin
    cover (fv_wrap);
    cover (fv_x == {WIDTH{1'b1}} && fv_y == {WIDTH{1'b1}});
    cover (fv_res == 2'd0 && fv_product != 0);
    cover (fv_neg[0] && fv_wrap);
  end

endmodule

// Radix-8 Booth rows sum to the digits' value times y, modulo 2^(2*WIDTH)
module fv_booth8_pp #(
    parameter integer WIDTH = 6
) (
    input wire [WIDTH/3:0] fv_neg,
    input wire [WIDTH/3:0] fv_one,
    input wire [WIDTH/3:0] fv_two,
    input wire [WIDTH/3:0] fv_three,
    input wire [WIDTH/3:0] fv_four,
    input wire [WIDTH-1:0] fv_y
);

  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer ROWS = DIGITS + 1;
  localparam integer ROW_W = 2 * WIDTH;
  localparam integer SUM_W = 3 * DIGITS + WIDTH + 8;

  // The triple comes from outside the unit, here in its fault-free form
  wire [WIDTH+1:0] fv_y3 = {2'b00, fv_y} + {1'b0, fv_y, 1'b0};
  wire [ROWS*ROW_W-1:0] fv_rows;

  erm_booth8_pp #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS),
      .ROWS  (ROWS),
      .ROW_W (ROW_W)
  ) u_dut (
      .pp_neg  (fv_neg),
      .pp_one  (fv_one),
      .pp_two  (fv_two),
      .pp_three(fv_three),
      .pp_four (fv_four),
      .pp_y    (fv_y),
      .pp_y3   (fv_y3),
      .pp_rows (fv_rows)
  );

  // Any legal digits, not only the encoder's, at most one select each
  reg [DIGITS-1:0] fv_multi;
  reg signed [SUM_W-1:0] fv_x;
  reg signed [SUM_W-1:0] fv_digit;
  reg [ROW_W-1:0] fv_row_sum;
  integer index;

  always @* begin
    fv_multi = {DIGITS{1'b0}};
    fv_x = {SUM_W{1'b0}};
    for (index = 0; index < DIGITS; index = index + 1) begin
      fv_multi[index] = {2'b00, fv_one[index]} + {2'b00, fv_two[index]}
          + {2'b00, fv_three[index]} + {2'b00, fv_four[index]} > 3'd1;
      fv_digit = $signed({{(SUM_W - 3) {1'b0}}, fv_four[index], fv_two[index], fv_one[index]}) +
          $signed({{(SUM_W - 2) {1'b0}}, fv_three[index], fv_three[index]});
      if (fv_neg[index]) fv_digit = -fv_digit;
      fv_x = fv_x + (fv_digit <<< (3 * index));
    end
    fv_row_sum = {ROW_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      fv_row_sum = fv_row_sum + fv_rows[index*ROW_W+:ROW_W];
    end
  end

  always @* assume (fv_multi == {DIGITS{1'b0}});

  wire signed [SUM_W-1:0] fv_y_wide = $signed({{(SUM_W - WIDTH) {1'b0}}, fv_y});
  wire signed [SUM_W-1:0] fv_product = fv_x * fv_y_wide;

  always @* begin
    assert (fv_row_sum == fv_product[ROW_W-1:0]);
  end

  // Negated rows, the -0 pattern, the 3y row and the largest multiplicand
  wire fv_y_max = fv_y == {WIDTH{1'b1}};

  always @* begin
    cover (fv_neg[0] && fv_four[0] && fv_y_max);
    cover (fv_neg[0] && !fv_one[0] && !fv_two[0] && !fv_three[0] && !fv_four[0] && fv_y != 0);
    cover (fv_three == {DIGITS{1'b1}} && fv_neg == {DIGITS{1'b1}} && fv_y_max);
    cover (fv_four[DIGITS-1] && fv_y_max);
    cover (fv_product == 0 && fv_y != 0 && fv_neg != 0);
  end

endmodule

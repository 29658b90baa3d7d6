// Booth rows sum to the digits' value times y plus 2^(2*WIDTH), exactly
module fv_booth_pp #(
    parameter integer WIDTH = 6
) (
    input wire [(WIDTH+1)/2-1:0] fv_neg,
    input wire [(WIDTH+1)/2-1:0] fv_one,
    input wire [(WIDTH+1)/2-1:0] fv_two,
    input wire [      WIDTH-1:0] fv_y
);

  localparam integer DIGITS = (WIDTH + 1) / 2;
  localparam integer ROWS = DIGITS + 1;
  localparam integer ROW_W = 2 * WIDTH + 1;
  localparam integer SUM_W = 2 * WIDTH + 8;

  wire [ROWS*ROW_W-1:0] fv_rows;

  erm_booth_pp #(
      .WIDTH(WIDTH)
  ) u_dut (
      .pp_neg (fv_neg),
      .pp_one (fv_one),
      .pp_two (fv_two),
      .pp_y   (fv_y),
      .pp_rows(fv_rows)
  );

  // Any legal digits, not only the encoder's
  always @* assume ((fv_one & fv_two) == {DIGITS{1'b0}});

  reg signed [SUM_W-1:0] fv_x;
  reg signed [SUM_W-1:0] fv_digit;
  reg [SUM_W-1:0] fv_row_sum;
  integer index;

  always @* begin
    fv_x = {SUM_W{1'b0}};
    for (index = 0; index < DIGITS; index = index + 1) begin
      fv_digit = $signed({{(SUM_W - 2) {1'b0}}, fv_two[index], fv_one[index]});
      if (fv_neg[index]) fv_digit = -fv_digit;
      fv_x = fv_x + (fv_digit <<< (2 * index));
    end
    fv_row_sum = {SUM_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      fv_row_sum = fv_row_sum + {{(SUM_W - ROW_W) {1'b0}}, fv_rows[index*ROW_W+:ROW_W]};
    end
  end

  wire signed [SUM_W-1:0] fv_y_wide = $signed({{(SUM_W - WIDTH) {fv_y[WIDTH-1]}}, fv_y});
  wire signed [SUM_W-1:0] fv_product = fv_x * fv_y_wide;
  wire [SUM_W-1:0] fv_offset = {{(SUM_W - 1) {1'b0}}, 1'b1} << (2 * WIDTH);

  always @* begin
    assert (fv_row_sum == $unsigned(fv_product) + fv_offset);
  end

  // Negated rows, the -0 pattern and the most negative multiplicand
  wire fv_y_min = fv_y == {1'b1, {(WIDTH - 1) {1'b0}}};

  always @* begin
    cover (fv_neg[DIGITS-1] && fv_two[DIGITS-1] && fv_y_min);
    cover (fv_neg[0] && !fv_one[0] && !fv_two[0] && fv_y != 0);
    cover (fv_neg == {DIGITS{1'b1}} && fv_one == {DIGITS{1'b1}} && fv_y_min);
    cover (fv_product == 0 && fv_y != 0 && fv_neg != 0);
  end

endmodule

// Booth digits recombine to the multiplier
module fv_booth_enc #(
    parameter integer WIDTH = 6
) (
    input wire [WIDTH-1:0] fv_x
);

  localparam integer DIGITS = (WIDTH + 1) / 2;
  localparam integer SUM_W = 2 * DIGITS + 4;

  wire [DIGITS-1:0] fv_neg;
  wire [DIGITS-1:0] fv_one;
  wire [DIGITS-1:0] fv_two;

  erm_booth_enc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .booth_x  (fv_x),
      .booth_neg(fv_neg),
      .booth_one(fv_one),
      .booth_two(fv_two)
  );

  // Digit values and their weighted sum
  reg signed [SUM_W-1:0] fv_digit[0:DIGITS-1];
  reg signed [SUM_W-1:0] fv_sum;
  integer index;

  always @* begin
    fv_sum = {SUM_W{1'b0}};
    for (index = 0; index < DIGITS; index = index + 1) begin
      fv_digit[index] =
          $signed({{(SUM_W - 2) {1'b0}}, fv_two[index], fv_one[index] & ~fv_two[index]});
      if (fv_neg[index]) fv_digit[index] = -fv_digit[index];
      fv_sum = fv_sum + (fv_digit[index] <<< (2 * index));
    end
  end

  wire signed [SUM_W-1:0] fv_x_wide = $signed({{(SUM_W - WIDTH) {fv_x[WIDTH-1]}}, fv_x});

  always @* begin
    assert (fv_sum == fv_x_wide);
    assert ((fv_one & fv_two) == {DIGITS{1'b0}});
  end

  // Every digit value at the top and bottom positions
  always @* begin
    cover (fv_digit[DIGITS-1] == -2);
    cover (fv_digit[DIGITS-1] == -1);
    cover (fv_digit[DIGITS-1] == 0 && fv_neg[DIGITS-1]);
    cover (fv_digit[DIGITS-1] == 1);
    cover (fv_digit[DIGITS-1] == 2);
    cover (fv_digit[0] == -2);
    cover (fv_digit[0] == -1);
    cover (fv_digit[0] == 1);
    cover (fv_x == {1'b1, {(WIDTH - 1) {1'b0}}});
  end

endmodule

// Radix-8 Booth digits recombine to the multiplier
module fv_booth8_enc #(
    parameter integer WIDTH = 6
) (
    input wire [WIDTH-1:0] fv_x
);

  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer SUM_W = 3 * DIGITS + 4;

  wire [DIGITS-1:0] fv_neg;
  wire [DIGITS-1:0] fv_one;
  wire [DIGITS-1:0] fv_two;
  wire [DIGITS-1:0] fv_three;
  wire [DIGITS-1:0] fv_four;

  erm_booth8_enc #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS)
  ) u_dut (
      .booth_x    (fv_x),
      .booth_neg  (fv_neg),
      .booth_one  (fv_one),
      .booth_two  (fv_two),
      .booth_three(fv_three),
      .booth_four (fv_four)
  );

  // Digit values, their weighted sum and the number of magnitude selects
  reg signed [SUM_W-1:0] fv_digit[0:DIGITS-1];
  reg signed [SUM_W-1:0] fv_sum;
  reg [DIGITS-1:0] fv_multi;
  integer index;

  always @* begin
    fv_sum   = {SUM_W{1'b0}};
    fv_multi = {DIGITS{1'b0}};
    for (index = 0; index < DIGITS; index = index + 1) begin
      fv_digit[index] = $signed({{(SUM_W - 3) {1'b0}}, fv_four[index], fv_two[index], fv_one[index]}
          ) + $signed({{(SUM_W - 2) {1'b0}}, fv_three[index], fv_three[index]});
      if (fv_neg[index]) fv_digit[index] = -fv_digit[index];
      fv_sum = fv_sum + (fv_digit[index] <<< (3 * index));
      fv_multi[index] = {2'b00, fv_one[index]} + {2'b00, fv_two[index]}
          + {2'b00, fv_three[index]} + {2'b00, fv_four[index]} > 3'd1;
    end
  end

  wire signed [SUM_W-1:0] fv_x_wide = $signed({{(SUM_W - WIDTH) {1'b0}}, fv_x});

  always @* begin
    assert (fv_sum == fv_x_wide);
    assert (fv_multi == {DIGITS{1'b0}});
    assert (!fv_neg[DIGITS-1]);
  end

  // Every digit value at the top and bottom positions, and the -0 pattern
  always @* begin
    cover (fv_digit[DIGITS-1] == 4);
    cover (fv_digit[DIGITS-1] == 3);
    cover (fv_digit[0] == -4);
    cover (fv_digit[0] == -3);
    cover (fv_digit[0] == 3);
    cover (fv_digit[1] == 4);
    cover (fv_digit[1] == -1);
    cover (fv_digit[1] == 0 && fv_neg[1]);
    cover (fv_x == {WIDTH{1'b1}});
  end

endmodule

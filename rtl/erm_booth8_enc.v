// Radix-8 Booth digits of an unsigned multiplier
module erm_booth8_enc #(
    parameter integer WIDTH  = 53,
    parameter integer DIGITS = WIDTH / 3 + 1
) (
    input wire [WIDTH-1:0] booth_x,

    // Digit i is (neg ? -1 : 1) times the one-hot magnitude, weight 8^i
    output wire [DIGITS-1:0] booth_neg,
    output wire [DIGITS-1:0] booth_one,
    output wire [DIGITS-1:0] booth_two,
    output wire [DIGITS-1:0] booth_three,
    output wire [DIGITS-1:0] booth_four
);

  localparam integer EXT_W = 3 * DIGITS + 1;

  // Multiplier with x[-1] = 0 and zeros above, so the top digit is never negative
  wire [EXT_W-1:0] booth_ext;
  assign booth_ext = {{(EXT_W - WIDTH - 1) {1'b0}}, booth_x, 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [3:0] booth_bits;
      wire [2:0] booth_low;

      assign booth_bits = booth_ext[3*digit+:4];

      // For a negative digit the low bits are inverted, which turns the
      // magnitude 4 - (2 b2 + b1 + b0) into the same sum. Pattern 1111 comes
      // out as neg with zero magnitude, which the rows turn into all ones
      // plus the negation bit.
      assign booth_low = booth_bits[2:0] ^ {3{booth_bits[3]}};

      assign booth_neg[digit] = booth_bits[3];
      assign booth_one[digit] = ~booth_low[2] & (booth_low[1] ^ booth_low[0]);
      assign booth_two[digit] = (~booth_low[2] & booth_low[1] & booth_low[0])
          | (booth_low[2] & ~booth_low[1] & ~booth_low[0]);
      assign booth_three[digit] = booth_low[2] & (booth_low[1] ^ booth_low[0]);
      assign booth_four[digit] = booth_low[2] & booth_low[1] & booth_low[0];
    end
  endgenerate

endmodule

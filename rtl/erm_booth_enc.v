// Radix-4 Booth digits of a signed multiplier
module erm_booth_enc #(
    parameter integer WIDTH  = 12,
    parameter integer DIGITS = (WIDTH + 1) / 2
) (
    input wire [WIDTH-1:0] booth_x,

    // Digit i is (neg ? -1 : 1) * (one + 2 * two), weight 4^i
    output wire [DIGITS-1:0] booth_neg,
    output wire [DIGITS-1:0] booth_one,
    output wire [DIGITS-1:0] booth_two
);

  localparam integer EXT_W = 2 * DIGITS + 1;

  // Multiplier with x[-1] = 0, sign-extended to whole digits
  wire [EXT_W-1:0] booth_ext;
  assign booth_ext = {{(EXT_W - WIDTH) {booth_x[WIDTH-1]}}, booth_x[WIDTH-2:0], 1'b0};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] booth_bits;
      assign booth_bits = booth_ext[2*digit+:3];

      // Pattern 111 comes out as neg with zero magnitude, which the rows
      // turn into all ones plus the negation bit, so we skip the extra gate.
      assign booth_neg[digit] = booth_bits[2];
      assign booth_one[digit] = booth_bits[1] ^ booth_bits[0];
      assign booth_two[digit] = (booth_bits[2] & ~booth_bits[1] & ~booth_bits[0])
          | (~booth_bits[2] & booth_bits[1] & booth_bits[0]);
    end
  endgenerate

endmodule

// Residue modulo 3 of a wide vector. Bit i weighs 2^i mod 3, which is 1 for
// even i and 2 for odd i, so each bit pair is one digit 0 to 3 and a balanced
// tree of 2-bit modulo-3 adders folds the digits. The result is 0, 1 or 2.
module erm_mod3 #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] mod3_in,
    output wire [      1:0] mod3_out
);

  `include "erm_mod3.vh"

  localparam integer DIGITS = (WIDTH + 1) / 2;
  localparam integer LEVELS = (DIGITS <= 1) ? 0 : $clog2(DIGITS);
  localparam integer LEAVES = 1 << LEVELS;

  wire [2*LEAVES-1:0] mod3_padded = {{(2 * LEAVES - WIDTH) {1'b0}}, mod3_in};

  genvar level;
  genvar idx;
  generate
    // Level 0 holds the digits with 3 folded to 0, level l has LEAVES >> l
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [2*(LEAVES>>level)-1:0] mod3_sum;

      for (idx = 0; idx < (LEAVES >> level); idx = idx + 1) begin : g_digit
        if (level == 0) begin : g_leaf
          wire [1:0] mod3_digit = mod3_padded[2*idx+:2];
          assign mod3_sum[2*idx+:2] = (mod3_digit == 2'd3) ? 2'd0 : mod3_digit;
        end else begin : g_add
          assign mod3_sum[2*idx+:2] = erm_mod3_add(
              g_level[level-1].mod3_sum[4*idx+:2], g_level[level-1].mod3_sum[4*idx+2+:2]
          );
        end
      end
    end
  endgenerate

  assign mod3_out = g_level[LEVELS].mod3_sum[1:0];

endmodule
